// Cycle reference of the external time-sync block, written from the
// time-sync page: pulse detection (section 4), states and modes (5), load
// value, drift and host load (6), window (7), desync (8), interrupt (9) and
// the APB registers and timing (3). One step per core cycle.
package tb_tsync_ref_pkg;

  // Register offsets and fields (time-sync page, section 3).
  localparam logic [11:0] REG_CONFIG = 12'h000;
  localparam logic [11:0] REG_CMD = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_FILTER = 12'h00C;
  localparam logic [11:0] REG_PERIOD = 12'h010;
  localparam logic [11:0] REG_TOLERANCE = 12'h014;
  localparam logic [11:0] REG_PRESET = 12'h018;
  localparam logic [11:0] REG_STICKY = 12'h01C;
  localparam logic [11:0] REG_IRQ_EN = 12'h020;
  localparam logic [11:0] REG_DRIFT = 12'h024;
  localparam logic [11:0] REG_DRIFT_MIN = 12'h028;
  localparam logic [11:0] REG_DRIFT_MAX = 12'h02C;
  localparam logic [11:0] REG_ACCEPT_CNT = 12'h030;
  localparam logic [11:0] REG_REJECT_CNT = 12'h034;
  localparam logic [11:0] REG_MISS_CNT = 12'h038;
  localparam logic [11:0] REG_DESYNC_CNT = 12'h03C;
  localparam int unsigned NUM_REGS = 16;

  localparam logic [31:0] CMD_ARM = 32'h1;
  localparam logic [31:0] CMD_STOP = 32'h2;
  localparam logic [31:0] CMD_CLEAR = 32'h4;
  localparam logic [31:0] CONFIG_CONTINUOUS = 32'h1;
  localparam logic [31:0] CONFIG_FALLING = 32'h2;

  localparam int unsigned ST_DISARMED = 0;
  localparam int unsigned ST_ARMED = 1;
  localparam int unsigned ST_TRACKING = 2;

  localparam int unsigned STICKY_ACCEPTED = 0;
  localparam int unsigned STICKY_REJECTED = 1;
  localparam int unsigned STICKY_MISSED = 2;
  localparam int unsigned STICKY_DESYNC = 3;
  localparam int unsigned STICKY_LOAD_LOST = 4;
  localparam int unsigned STICKY_W = 5;

  localparam logic [31:0] FILTER_RESET = 32'h1;
  localparam logic [31:0] PERIOD_RESET = 32'h02EE_0000;
  localparam logic [31:0] TOLERANCE_RESET = 32'h1000;
  localparam int unsigned COUNT_MAX = 16'hFFFF;
  // The pulse-length count h stops at 2^17 - 1 (section 4).
  localparam int unsigned H_MAX = (1 << 17) - 1;
  localparam int unsigned FINE_MAX = 16'hFFFF;

  class tsync_ref;
    int unsigned fine_div;
    int unsigned nb_desync;
    longint second_cycles;

    // --------------------------------------------- state of the cycle
    bit sync_ff1, level;
    int unsigned h_prev;
    int unsigned state;
    longint unsigned window_count;
    bit mode_continuous, edge_falling;
    logic [15:0] filter;
    logic [27:0] period;
    logic [23:0] tolerance;
    logic [31:0] preset;
    bit preset_pend;
    logic [STICKY_W-1:0] sticky, irq_en;
    logic signed [31:0] drift, drift_min, drift_max;
    bit drift_valid;
    int unsigned accept_cnt, reject_cnt, miss_cnt, desync_cnt;
    bit desync;
    // APB transfer whose setup phase was the last cycle.
    bit apb_setup_q, apb_write_q, apb_err_q;
    logic [11:0] apb_addr_q;
    logic [31:0] apb_wdata_q;
    // Outputs of the cycle.
    bit load_o, irq_o, pready_o, pslverr_o, prdata_care;
    logic [31:0] coarse_o, prdata_o;

    // ------------------------------------- what the last step decided
    bit ev_det, ev_accept, ev_reject, ev_miss, ev_desync, ev_second, ev_load_lost_d;
    bit ev_load_lost_d1, ev_desync_clear, ev_half_second, ev_load_preset, ev_second_disarmed;
    logic signed [31:0] ev_drift;
    // Window position of the last step's pulse, and its bounds.
    bit ev_tracking, ev_pend;
    longint unsigned ev_window, ev_lo, ev_hi;

    function new(int unsigned fine_div_value, int unsigned nb_value);
      fine_div = fine_div_value;
      nb_desync = nb_value;
      second_cycles = 64'(65536) * fine_div_value;
      reset();
    endfunction

    function void reset();
      sync_ff1 = 1'b0;
      level = 1'b0;
      h_prev = 0;
      state = ST_DISARMED;
      window_count = 0;
      mode_continuous = 1'b0;
      edge_falling = 1'b0;
      filter = 16'(FILTER_RESET);
      period = 28'(PERIOD_RESET);
      tolerance = 24'(TOLERANCE_RESET);
      preset = '0;
      preset_pend = 1'b0;
      sticky = '0;
      irq_en = '0;
      drift = '0;
      drift_min = '0;
      drift_max = '0;
      drift_valid = 1'b0;
      accept_cnt = 0;
      reject_cnt = 0;
      miss_cnt = 0;
      desync_cnt = 0;
      desync = 1'b0;
      apb_setup_q = 1'b0;
      apb_write_q = 1'b0;
      apb_err_q = 1'b0;
      apb_addr_q = '0;
      apb_wdata_q = '0;
      load_o = 1'b0;
      irq_o = 1'b0;
      pready_o = 1'b0;
      pslverr_o = 1'b0;
      prdata_care = 1'b1;
      coarse_o = '0;
      prdata_o = '0;
      clear_events();
    endfunction

    function void clear_events();
      ev_det = 1'b0;
      ev_accept = 1'b0;
      ev_reject = 1'b0;
      ev_miss = 1'b0;
      ev_desync = 1'b0;
      ev_second = 1'b0;
      ev_load_lost_d = 1'b0;
      ev_load_lost_d1 = 1'b0;
      ev_desync_clear = 1'b0;
      ev_half_second = 1'b0;
      ev_load_preset = 1'b0;
      ev_second_disarmed = 1'b0;
      ev_drift = '0;
      ev_tracking = 1'b0;
      ev_pend = 1'b0;
      ev_window = 0;
      ev_lo = 0;
      ev_hi = 0;
    endfunction

    // ------------------------------------ decisions of the current cycle
    function int unsigned filter_n();
      return (filter == 0) ? 1 : int'(filter);
    endfunction

    function int unsigned h_now();
      bit active;
      active = level ^ edge_falling;
      if (!active) return 0;
      return (h_prev >= H_MAX) ? H_MAX : h_prev + 1;
    endfunction

    function bit det_now();
      return h_now() == filter_n();
    endfunction

    function longint unsigned window_lo();
      return (tolerance >= period) ? 1 : longint'(period) - longint'(tolerance);
    endfunction

    function longint unsigned window_hi();
      return longint'(period) + longint'(tolerance);
    endfunction

    function bit inside_now();
      return window_count >= window_lo() && window_count <= window_hi();
    endfunction

    function bit accept_now();
      return det_now() && (state == ST_ARMED || (state == ST_TRACKING && inside_now()));
    endfunction

    function bit reject_now();
      return det_now() && state == ST_TRACKING && !inside_now();
    endfunction

    function bit miss_now();
      return !det_now() && state == ST_TRACKING && window_count == window_hi();
    endfunction

    // Register value in the setup cycle of a read; err for an unmapped
    // offset.
    function logic [31:0] read_value(logic [11:0] addr, output bit err);
      logic [11:0] offset;
      offset = {addr[11:2], 2'b00};
      err = 1'b0;
      case (offset)
        REG_CONFIG: return {30'b0, edge_falling, mode_continuous};
        REG_CMD: return '0;
        REG_STATUS: return {26'b0, drift_valid, level, desync, preset_pend, 2'(state)};
        REG_FILTER: return {16'b0, filter};
        REG_PERIOD: return {4'b0, period};
        REG_TOLERANCE: return {8'b0, tolerance};
        REG_PRESET: return preset;
        REG_STICKY: return {27'b0, sticky};
        REG_IRQ_EN: return {27'b0, irq_en};
        REG_DRIFT: return drift;
        REG_DRIFT_MIN: return drift_valid ? drift_min : '0;
        REG_DRIFT_MAX: return drift_valid ? drift_max : '0;
        REG_ACCEPT_CNT: return 32'(accept_cnt);
        REG_REJECT_CNT: return 32'(reject_cnt);
        REG_MISS_CNT: return 32'(miss_cnt);
        REG_DESYNC_CNT: return 32'(desync_cnt);
        default: begin
          err = 1'b1;
          return '0;
        end
      endcase
    endfunction

    // PSLVERR of a write, decided in its setup cycle.
    function bit write_error(logic [11:0] addr, logic [31:0] wdata);
      logic [11:0] offset;
      bit rwi_locked;
      offset = {addr[11:2], 2'b00};
      rwi_locked = state != ST_DISARMED;
      case (offset)
        REG_CONFIG, REG_FILTER, REG_TOLERANCE: return rwi_locked;
        REG_PERIOD: return rwi_locked || wdata[27:0] == 0;
        REG_CMD, REG_PRESET, REG_STICKY, REG_IRQ_EN: return 1'b0;
        default: return 1'b1;
      endcase
    endfunction

    static function int unsigned sat_inc(int unsigned value, bit event_now);
      if (!event_now) return value;
      return (value >= COUNT_MAX) ? COUNT_MAX : value + 1;
    endfunction

    // ------------------------------------------------------- one edge
    // Inputs of cycle c; the object then holds the state of cycle c+1.
    function void step(bit rst_n, bit sync_in, bit psel, bit penable, bit pwrite,
                       logic [11:0] paddr, logic [31:0] pwdata, logic [31:0] time_coarse,
                       logic [15:0] time_fine, logic [9:0] time_presc, bit host_load);
      bit accept, reject, missed, det, second, load_lost, desync_event;
      bit wr_now, w_arm, w_stop, w_clear, w_preset, w_sticky, w_irq_en;
      bit w_config, w_filter, w_period, w_tolerance, read_err;
      logic [11:0] woffset;
      logic [31:0] wdata, rvalue;
      longint q;
      logic signed [31:0] drift_new;
      logic [31:0] nearest, load_value;
      int unsigned next_state;
      int unsigned h_cycle;
      logic [STICKY_W-1:0] events;
      clear_events();
      if (!rst_n) begin
        reset();
        return;
      end
      // APB: a write acts on the edge that ends its access phase, as its
      // setup cycle decided.
      wr_now = apb_setup_q && psel && penable && apb_write_q && !apb_err_q;
      woffset = {apb_addr_q[11:2], 2'b00};
      wdata = apb_wdata_q;
      w_config = wr_now && woffset == REG_CONFIG;
      w_filter = wr_now && woffset == REG_FILTER;
      w_period = wr_now && woffset == REG_PERIOD;
      w_tolerance = wr_now && woffset == REG_TOLERANCE;
      w_preset = wr_now && woffset == REG_PRESET;
      w_sticky = wr_now && woffset == REG_STICKY;
      w_irq_en = wr_now && woffset == REG_IRQ_EN;
      w_arm = wr_now && woffset == REG_CMD && wdata[0];
      w_stop = wr_now && woffset == REG_CMD && wdata[1];
      w_clear = wr_now && woffset == REG_CMD && wdata[2];

      // Pulse judged by the state of this cycle.
      h_cycle = h_now();
      det = det_now();
      accept = accept_now();
      reject = reject_now();
      missed = miss_now();

      // Accepted pulse: drift and nearest second from the time of cycle d.
      q = longint'(time_fine) * fine_div + longint'(time_presc) + 2;
      if (q < second_cycles / 2) begin
        drift_new = 32'(q);
        nearest   = time_coarse;
      end else begin
        drift_new = 32'(q - second_cycles);
        nearest   = time_coarse + 1;
      end
      load_value = (!mode_continuous || preset_pend) ? preset : nearest;

      // Desync: a carry into coarse that no load overrides.
      second = time_fine == 16'(FINE_MAX) && time_presc == 10'(fine_div - 1) && !host_load
          && !load_o;
      desync_event = !accept && state != ST_DISARMED && second && desync_cnt < nb_desync
          && desync_cnt + 1 == nb_desync;
      load_lost = (accept && host_load) || (load_o && host_load);
      events = {load_lost, desync_event, missed, reject, accept};

      ev_det = det;
      ev_accept = accept;
      ev_reject = reject;
      ev_miss = missed;
      ev_desync = desync_event;
      ev_second = second && state != ST_DISARMED;
      ev_second_disarmed = second && state == ST_DISARMED;
      ev_load_lost_d = accept && host_load;
      ev_load_lost_d1 = load_o && host_load;
      ev_desync_clear = accept && desync;
      ev_half_second = accept && q == second_cycles / 2;
      ev_load_preset = accept && (!mode_continuous || preset_pend);
      ev_drift = drift_new;
      ev_tracking = state == ST_TRACKING;
      ev_pend = preset_pend;
      ev_window = window_count;
      ev_lo = window_lo();
      ev_hi = window_hi();

      // APB outputs of the next cycle, from this cycle's setup phase.
      rvalue = read_value(paddr, read_err);
      pready_o = psel && !penable;
      pslverr_o = psel && !penable && (pwrite ? write_error(paddr, pwdata) : read_err);
      prdata_o = (psel && !penable && !pwrite && !read_err) ? rvalue : '0;
      // PRDATA of a failing transfer is not fixed by the page.
      prdata_care = !(psel && !penable && pslverr_o);
      apb_setup_q = psel && !penable;
      apb_write_q = pwrite;
      apb_err_q = pslverr_o;
      apb_addr_q = paddr;
      apb_wdata_q = pwdata;

      // Interrupt from this cycle's flags and mask.
      irq_o = |(sticky & irq_en);

      // Load request.
      if (accept && !host_load) coarse_o = load_value;
      load_o = accept && !host_load;

      // State, priority order of section 5.
      if (w_stop) next_state = ST_DISARMED;
      else if (w_arm) next_state = ST_ARMED;
      else if (accept) next_state = mode_continuous ? ST_TRACKING : ST_DISARMED;
      else next_state = state;

      // Window counter (section 7).
      if (accept) window_count = 1;
      else if (missed) window_count = longint'(tolerance) + 1;
      else if (state == ST_TRACKING) window_count = window_count + 1;
      else window_count = 0;

      // Desync count (section 8).
      if (accept) desync_cnt = 0;
      else if (state == ST_DISARMED) desync_cnt = desync_cnt;
      else if (second && desync_cnt < nb_desync) desync_cnt = desync_cnt + 1;
      if (accept) desync = 1'b0;
      else if (desync_event) desync = 1'b1;

      // Counters and drift: clear first, then the event.
      if (w_clear) begin
        accept_cnt  = 0;
        reject_cnt  = 0;
        miss_cnt    = 0;
        drift_valid = 1'b0;
      end
      accept_cnt = sat_inc(accept_cnt, accept);
      reject_cnt = sat_inc(reject_cnt, reject);
      miss_cnt   = sat_inc(miss_cnt, missed);
      if (accept) begin
        drift = drift_new;
        if (!drift_valid) begin
          drift_min = drift_new;
          drift_max = drift_new;
        end else begin
          if (drift_new < drift_min) drift_min = drift_new;
          if (drift_new > drift_max) drift_max = drift_new;
        end
        drift_valid = 1'b1;
      end

      // PRESET and its pending flag: the pulse used the old values.
      if (w_preset) begin
        preset = wdata;
        preset_pend = 1'b1;
      end else if (accept) begin
        preset_pend = 1'b0;
      end

      sticky = (w_sticky ? (sticky & ~wdata[STICKY_W-1:0]) : sticky) | events;
      if (w_irq_en) irq_en = wdata[STICKY_W-1:0];
      if (w_config) begin
        mode_continuous = wdata[0];
        edge_falling = wdata[1];
      end
      if (w_filter) filter = wdata[15:0];
      if (w_period) period = wdata[27:0];
      if (w_tolerance) tolerance = wdata[23:0];
      state = next_state;

      // Filter and synchronizer.
      h_prev = h_cycle;
      level = sync_ff1;
      sync_ff1 = sync_in;
    endfunction

  endclass

endpackage
