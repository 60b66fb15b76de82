// Unit bench of the external time-sync block: elver_tsync_top against the
// cycle reference of the time-sync page, every output compared in every
// cycle; one environment drives a real elver_timebase through the time-load
// port, the other drives the time inputs itself.
module tb_tsync_env
  import elver_pkg::*;
  import tb_tsync_ref_pkg::*;
#(
    parameter string NAME = "env",
    parameter int unsigned DIV = 4,
    parameter int unsigned NB = 3,
    parameter int unsigned SEED = 1,
    // 1: the time inputs come from elver_timebase, loaded by the block and
    // by a host load driver; 0: the bench drives them, with jumps.
    parameter bit CORE_TIME = 1'b1,
    // Run the counter saturation phase (long).
    parameter bit SATURATE = 1'b0,
    parameter int unsigned RANDOM_CYCLES = 200000
) (
    input  logic clk,
    output logic done
);

  localparam longint SECOND = 64'(65536) * DIV;
  localparam int unsigned REPORTS_MAX = 8;

  // ------------------------------------------------------------ the DUT
  logic rst_n;
  logic sync_in;
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic tload_load;
  logic [31:0] tload_coarse;
  logic [15:0] tload_fine;
  logic [31:0] time_coarse;
  logic [15:0] time_fine;
  logic [9:0] time_presc;
  logic time_host_load;
  logic irq, desync;

  elver_tsync_top #(
      .FINE_DIV_P(DIV),
      .NB_SECOND_DESYNC_P(NB)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .sync_i          (sync_in),
      .apb_psel_i      (psel),
      .apb_penable_i   (penable),
      .apb_pwrite_i    (pwrite),
      .apb_paddr_i     (paddr),
      .apb_pwdata_i    (pwdata),
      .apb_prdata_o    (prdata),
      .apb_pready_o    (pready),
      .apb_pslverr_o   (pslverr),
      .tload_load_o    (tload_load),
      .tload_coarse_o  (tload_coarse),
      .tload_fine_o    (tload_fine),
      .time_coarse_i   (time_coarse),
      .time_fine_i     (time_fine),
      .time_presc_i    (time_presc),
      .time_host_load_i(time_host_load),
      .irq_o           (irq),
      .desync_o        (desync)
  );

  // Host LOAD_TIME driven by the bench (one cycle).
  logic host_load;
  logic [31:0] host_coarse;
  logic [15:0] host_fine;
  // Time inputs when the bench drives them.
  logic [31:0] free_coarse;
  logic [15:0] free_fine;
  logic [9:0] free_presc;

  if (CORE_TIME) begin : g_core_time
    elver_time_if time_bus ();
    elver_tload_if tload_bus ();
    elver_timebase #(
        .FINE_DIV_P(DIV)
    ) u_timebase (
        .clk_i (clk),
        .rst_ni(rst_n),
        .tbase (time_bus.src),
        .tload (tload_bus.tbase)
    );
    assign time_bus.load         = host_load;
    assign time_bus.load_coarse  = host_coarse;
    assign time_bus.load_fine    = host_fine;
    assign tload_bus.load        = tload_load;
    assign tload_bus.load_coarse = tload_coarse;
    assign tload_bus.load_fine   = tload_fine;
    assign time_coarse           = tload_bus.coarse;
    assign time_fine             = tload_bus.fine;
    assign time_presc            = tload_bus.presc;
    assign time_host_load        = tload_bus.host_load;
  end else begin : g_free_time
    assign time_coarse    = free_coarse;
    assign time_fine      = free_fine;
    assign time_presc     = free_presc;
    assign time_host_load = host_load;
  end

  // ---------------------------------------------------------- reference
  tsync_ref ref_model;
  // Time base reference (sequencer specification, section 11): the host
  // load wins over the port's, which wins over the tick. In CORE_TIME it
  // predicts elver_timebase; otherwise it is the bench's time source.
  logic [31:0] tb_coarse;
  logic [15:0] tb_fine;
  logic [9:0] tb_presc;

  function automatic void time_step(bit reset_now, bit host_now, logic [31:0] host_c,
                                    logic [15:0] host_f, bit port_now, logic [31:0] port_c);
    if (reset_now) begin
      tb_coarse = '0;
      tb_fine   = '0;
      tb_presc  = '0;
    end else if (host_now) begin
      tb_coarse = host_c;
      tb_fine   = host_f;
      tb_presc  = '0;
    end else if (port_now) begin
      tb_coarse = port_c;
      tb_fine   = '0;
      tb_presc  = '0;
    end else if (tb_presc == 10'(DIV - 1)) begin
      tb_presc = '0;
      tb_fine  = tb_fine + 1'b1;
      if (tb_fine == '0) tb_coarse = tb_coarse + 1;
    end else begin
      tb_presc = tb_presc + 1'b1;
    end
  endfunction

  // --------------------------------------------------------- counters
  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  int unsigned seen[string];
  bit checking = 1'b0;

  function automatic void saw(string what);
    if (!seen.exists(what)) seen[what] = 0;
    seen[what]++;
  endfunction

  function automatic void compare(string signal_name, logic [31:0] got, logic [31:0] expected);
    if (got !== expected) begin
      mismatches++;
      if (mismatches <= REPORTS_MAX)
        $display(
            "FAIL tb_tsync %s: cycle %0d %s expected 0x%0h got 0x%0h",
            NAME,
            cycle,
            signal_name,
            expected,
            got
        );
    end
  endfunction

  function automatic void compare_outputs();
    compare("tload_load_o", 32'(tload_load), 32'(ref_model.load_o));
    compare("tload_coarse_o", tload_coarse, ref_model.coarse_o);
    compare("tload_fine_o", 32'(tload_fine), 32'h0);
    compare("irq_o", 32'(irq), 32'(ref_model.irq_o));
    compare("desync_o", 32'(desync), 32'(ref_model.desync));
    compare("apb_pready_o", 32'(pready), 32'(ref_model.pready_o));
    compare("apb_pslverr_o", 32'(pslverr), 32'(ref_model.pslverr_o));
    if (ref_model.prdata_care) compare("apb_prdata_o", prdata, ref_model.prdata_o);
    if (CORE_TIME) begin
      compare("time base coarse", time_coarse, tb_coarse);
      compare("time base fine", 32'(time_fine), 32'(tb_fine));
      compare("time base presc", 32'(time_presc), 32'(tb_presc));
      compare("time base host_load", 32'(time_host_load), 32'(host_load));
    end
  endfunction

  // ------------------------------------------------------ APB requester
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_op_t;
  apb_op_t apb_q[$];
  int apb_phase = 0;  // 0 idle, 1 setup in the last cycle
  apb_op_t apb_cur;

  // Same-cycle hooks: the op is started so that its access phase is the
  // cycle in which the condition holds.
  typedef enum int {
    HOOK_NONE,
    HOOK_JUDGED,
    HOOK_ACCEPT,
    HOOK_REJECT,
    HOOK_MISS
  } hook_e;
  hook_e hook_kind = HOOK_NONE;
  apb_op_t hook_op;
  string hook_name;

  // Host load hooks: in the decision cycle of the next accepted pulse, or
  // in the cycle of its load request.
  bit host_at_decision = 1'b0;
  bit host_at_request = 1'b0;
  // Time hooks (bench-driven time only): the time inputs of the next
  // decision cycle.
  bit time_hook = 1'b0;
  logic [31:0] time_hook_coarse;
  logic [15:0] time_hook_fine;
  logic [9:0] time_hook_presc;

  // ---------------------------------------------------- pulse generator
  typedef struct {
    longint unsigned start;
    int unsigned width;
  } pulse_t;
  pulse_t pulses[$];
  bit sync_idle = 1'b0;
  bit pg_on = 1'b0;
  longint unsigned pg_nominal = 0;
  int unsigned pg_period = 100;
  int unsigned pg_jitter = 0;
  int unsigned pg_edge = 0;
  int unsigned pg_out = 0;
  int unsigned pg_out_pm = 0;
  int unsigned pg_miss_pm = 0;
  int unsigned pg_extra_pm = 0;
  int unsigned pg_width_min = 1;
  int unsigned pg_width_max = 1;
  int unsigned host_pm = 0;  // random host loads per 100,000 cycles
  int unsigned jump_pm = 0;  // random time jumps per 100,000 cycles
  int unsigned reset_pm = 0;  // random resets per 1,000,000 cycles
  bit reset_req = 1'b0;
  int unsigned bench_n = 1;

  function automatic int unsigned pick_width();
    int unsigned width;
    width = $urandom_range(pg_width_max, pg_width_min);
    if (width == 0) width = 1;
    return width;
  endfunction

  function automatic void schedule(longint unsigned start, int unsigned width);
    pulses.push_back('{start, width});
    if (width + 1 == bench_n && ref_model.state != ST_DISARMED) saw("glitch_filter_minus_1");
    if (width == bench_n && ref_model.state != ST_DISARMED) saw("pulse_equal_filter");
  endfunction

  // Pulse generator: one pulse per nominal period, with an offset inside
  // +/- pg_jitter, sometimes pushed out by pg_out cycles, sometimes
  // missing, sometimes with an extra pulse half a period later.
  function automatic void pulse_tick();
    if (pg_on && cycle >= pg_nominal) begin
      longint offset;
      pg_nominal = pg_nominal + pg_period;
      if ($urandom_range(999, 0) < pg_miss_pm) begin
        saw("pulse_skipped");
      end else begin
        // On time, at the window's edges (seen from a pulse on time), inside
        // it, or outside by pg_out.
        case ($urandom_range(
            5, 0
        ))
          0, 1: offset = 0;
          2: offset = ($urandom_range(1, 0) ? 1 : -1) * longint'(pg_edge);
          default: offset = longint'($urandom_range(2 * pg_jitter, 0)) - pg_jitter;
        endcase
        if ($urandom_range(999, 0) < pg_out_pm) offset = ($urandom_range(1, 0) ? 1 : -1) * pg_out;
        if (longint'(pg_nominal) + offset > longint'(cycle) + 1)
          schedule(longint'(pg_nominal) + offset, pick_width());
      end
      if ($urandom_range(999, 0) < pg_extra_pm) schedule(pg_nominal - pg_period / 2, pick_width());
    end
  endfunction

  function automatic bit pulse_level();
    bit active;
    active = 1'b0;
    foreach (pulses[i]) begin
      if (cycle >= pulses[i].start && cycle < pulses[i].start + pulses[i].width) active = 1'b1;
    end
    while (pulses.size() > 0 && pulses[0].start + pulses[0].width <= cycle)
    void'(pulses.pop_front());
    return active ? !sync_idle : sync_idle;
  endfunction

  // ------------------------------------------------------- cycle loop
  function automatic bit hook_holds(tsync_ref probe);
    case (hook_kind)
      HOOK_JUDGED: return probe.accept_now() || probe.reject_now();
      HOOK_ACCEPT: return probe.accept_now();
      HOOK_REJECT: return probe.reject_now();
      HOOK_MISS: return probe.miss_now();
      default: return 1'b0;
    endcase
  endfunction

  // Latency figure (time-sync page, section 11): core edges from the change
  // of sync_i to the edge that loads the time base, N + 3 when the change
  // meets the first edge. The pin changes half a cycle before an edge; the
  // cycle of the change is kept, the first edge after it counting 1.
  longint unsigned rise_cycle = 0;
  longint unsigned accepted_rise = 0;
  int unsigned accepted_n = 0;
  int unsigned latency_min = 0;
  int unsigned latency_max = 0;
  int unsigned latency_count = 0;
  bit sync_active_q = 1'b0;

  function automatic void measure_latency(bit port_now, bit host_now, int unsigned filter_now,
                                          longint unsigned rise_now);
    if (port_now && !host_now) begin
      int unsigned edges;
      edges = int'(cycle + 1 - accepted_rise);
      if (latency_count == 0 || edges < latency_min) latency_min = edges;
      if (latency_count == 0 || edges > latency_max) latency_max = edges;
      latency_count++;
      if (edges != accepted_n + 3) begin
        mismatches++;
        $display("FAIL tb_tsync %s: cycle %0d load %0d edges after the sync_i change, filter %0d",
                 NAME, cycle, edges, accepted_n);
      end
    end
    if (ref_model.ev_accept) begin
      accepted_rise = rise_now;
      accepted_n = filter_now;
    end
  endfunction

  task automatic drive_cycle();
    longint unsigned rise_before;
    int unsigned filter_now;
    bit port_before;
    logic [31:0] port_coarse_before;
    tsync_ref probe;
    rst_n = !reset_req;
    if (!reset_req && reset_pm != 0 && $urandom_range(999_999, 0) < reset_pm) rst_n = 1'b0;
    reset_req = 1'b0;
    if (!rst_n) begin
      saw("reset");
      sync_idle = 1'b0;
      bench_n   = 1;
      pulses.delete();
    end
    pulse_tick();
    sync_in = pulse_level();
    // A pulse decided in this cycle began before it: keep the last rise.
    rise_before = rise_cycle;
    if ((sync_in != sync_idle) && !sync_active_q) rise_cycle = cycle;
    sync_active_q = sync_in != sync_idle;
    // Host load: at random, and on the hooks of an accepted pulse.
    host_load = 1'b0;
    host_coarse = $urandom;
    host_fine = 16'($urandom);
    if (rst_n && ref_model.accept_now() && host_at_decision) begin
      host_load = 1'b1;
      host_at_decision = 1'b0;
    end else if (rst_n && ref_model.load_o && host_at_request) begin
      host_load = 1'b1;
      host_at_request = 1'b0;
    end else if (host_pm != 0 && $urandom_range(99_999, 0) < host_pm) begin
      host_load = 1'b1;
      // Often just before a fine wrap, so that coarse seconds come fast.
      if ($urandom_range(1, 0)) host_fine = 16'hFFFF - 16'($urandom_range(3, 0));
    end
    // Bench-driven time: jumps, and the hook of the next decision.
    if (!CORE_TIME) begin
      if (rst_n && time_hook && ref_model.accept_now()) begin
        tb_coarse = time_hook_coarse;
        tb_fine   = time_hook_fine;
        tb_presc  = time_hook_presc;
        time_hook = 1'b0;
        saw("time_hook");
      end else if (jump_pm != 0 && $urandom_range(99_999, 0) < jump_pm) begin
        // Half of the jumps land a few cycles before a coarse second.
        tb_coarse = $urandom_range(3, 0) == 0 ? '1 : $urandom;
        if ($urandom_range(1, 0)) begin
          tb_fine  = 16'hFFFF;
          tb_presc = 10'(DIV - 1 - $urandom_range(DIV > 32 ? 30 : DIV - 1, 0));
        end else begin
          tb_fine  = 16'($urandom);
          tb_presc = $urandom_range(7, 0) == 0 ? 10'($urandom) : 10'($urandom_range(DIV - 1, 0));
        end
      end
      free_coarse = tb_coarse;
      free_fine   = tb_fine;
      free_presc  = tb_presc;
    end
    // APB: the access phase follows its setup; a new setup may follow an
    // access at once.
    if (apb_phase == 1) begin
      penable   = 1'b1;
      apb_phase = 2;
    end else begin
      bit start;
      start = 1'b0;
      if (hook_kind != HOOK_NONE && rst_n) begin
        probe = new ref_model;
        probe.step(rst_n, sync_in, 1'b1, 1'b0, hook_op.write, hook_op.addr, hook_op.data,
                   time_coarse, time_fine, time_presc, host_load);
        if (hook_holds(probe)) begin
          apb_cur   = hook_op;
          start     = 1'b1;
          hook_kind = HOOK_NONE;
          saw(hook_name);
        end
      end else if (apb_q.size() > 0 && $urandom_range(3, 0) != 0) begin
        apb_cur = apb_q.pop_front();
        start   = 1'b1;
      end
      if (start) begin
        psel      = 1'b1;
        penable   = 1'b0;
        pwrite    = apb_cur.write;
        paddr     = apb_cur.addr;
        pwdata    = apb_cur.data;
        apb_phase = 1;
      end else begin
        psel      = 1'b0;
        penable   = 1'b0;
        pwrite    = $urandom_range(1, 0);
        paddr     = 12'($urandom);
        pwdata    = $urandom;
        apb_phase = 0;
      end
    end
    if (!rst_n) apb_phase = 0;
    #1;
    port_before = ref_model.load_o;
    port_coarse_before = ref_model.coarse_o;
    filter_now = ref_model.filter_n();
    ref_model.step(rst_n, sync_in, psel, penable, pwrite, paddr, pwdata, time_coarse, time_fine,
                   time_presc, time_host_load);
    time_step(!rst_n, host_load, host_coarse, host_fine, port_before, port_coarse_before);
    note_events();
    if (rst_n) measure_latency(port_before, host_load, filter_now, rise_before);
  endtask

  function automatic void note_events();
    if (ref_model.ev_accept) begin
      saw(ref_model.mode_continuous ? "accepted_continuous" : "accepted_one_shot");
      if (ref_model.edge_falling) saw("accepted_falling_edge");
      if (ref_model.ev_drift < 0) saw("drift_negative");
      if (ref_model.ev_drift > 0) saw("drift_positive");
      if (ref_model.ev_half_second) saw("drift_half_second");
      if (!ref_model.mode_continuous)
        saw(ref_model.ev_pend ? "one_shot_preset_written" : "one_shot_preset_not_written");
      if (ref_model.ev_load_preset) saw("load_preset");
      else saw("load_nearest");
      if (ref_model.ev_second) saw("accepted_with_second");
    end
    if (ref_model.ev_second && !ref_model.ev_accept)
      saw(ref_model.state == ST_ARMED ? "second_counted_armed" : "second_counted");
    if (ref_model.ev_second_disarmed && ref_model.desync_cnt != 0) saw("second_held_disarmed");
    if (ref_model.ev_accept && ref_model.state == ST_TRACKING && ref_model.window_count == 1)
      saw("tracking");
    if (ref_model.ev_reject) saw("rejected");
    if (ref_model.ev_accept && ref_model.ev_tracking) begin
      if (ref_model.ev_window == ref_model.ev_hi) saw("accept_window_last_cycle");
      if (ref_model.ev_window == ref_model.ev_lo && ref_model.ev_lo > 1)
        saw("accept_window_first_cycle");
    end
    if (ref_model.ev_reject && ref_model.ev_window + 1 == ref_model.ev_lo)
      saw("reject_one_cycle_early");
    if (ref_model.ev_miss) saw("missed");
    if (ref_model.ev_desync) saw("desync_set");
    if (ref_model.ev_desync_clear) saw("desync_cleared");
    if (ref_model.ev_load_lost_d) saw("host_load_at_decision");
    if (ref_model.ev_load_lost_d1) saw("host_load_at_request");
    if (ref_model.ev_det && !ref_model.ev_accept && !ref_model.ev_reject) saw("detect_ignored");
    if (ref_model.pslverr_o) saw("pslverr");
    if (ref_model.irq_o) saw("irq");
    if (ref_model.accept_cnt == COUNT_MAX) saw("accept_saturated");
    if (ref_model.reject_cnt == COUNT_MAX) saw("reject_saturated");
    if (ref_model.miss_cnt == COUNT_MAX) saw("miss_saturated");
  endfunction

  initial begin
    ref_model = new(DIV, NB);
    rst_n = 1'b0;
    sync_in = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    host_load = 1'b0;
    host_coarse = '0;
    host_fine = '0;
    free_coarse = '0;
    free_fine = '0;
    free_presc = '0;
    tb_coarse = '0;
    tb_fine = '0;
    tb_presc = '0;
    reset_req = 1'b1;
    forever begin
      @(negedge clk);
      // The outputs of the cycle after the first reset edge and later.
      if (checking) compare_outputs();
      if (!rst_n) checking = 1'b1;
      drive_cycle();
      cycle++;
    end
  end

  // --------------------------------------------------------- sequences
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    apb_q.push_back('{1'b1, addr, data});
  endtask

  task automatic apb_read(logic [11:0] addr);
    apb_q.push_back('{1'b0, addr, 32'($urandom)});
  endtask

  task automatic apb_drain();
    while (apb_q.size() > 0 || apb_phase != 0) @(negedge clk);
  endtask

  task automatic read_all();
    for (int i = 0; i < NUM_REGS; i++) apb_read(12'(4 * i));
  endtask

  task automatic do_reset();
    reset_req = 1'b1;
    apb_q.delete();
    wait_cycles(3);
  endtask

  task automatic wait_state(int unsigned state_value, int unsigned limit);
    int unsigned count;
    count = 0;
    while (ref_model.state != state_value && count < limit) begin
      @(negedge clk);
      count++;
    end
  endtask

  // EDGE changes with the pin at the new inactive level, held from well
  // before the change.
  task automatic set_config(bit continuous, bit falling);
    pg_on = 1'b0;
    pulses.delete();
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
    sync_idle = falling;
    wait_cycles(bench_n + 8);
    apb_write(REG_CONFIG, {30'b0, falling, continuous});
    apb_drain();
    wait_cycles(2);
  endtask

  task automatic set_filter(int unsigned filter_value);
    apb_write(REG_FILTER, 32'(filter_value) | ($urandom_range(1, 0) ? 32'hABCD_0000 : 0));
    apb_drain();
    bench_n = filter_value == 0 ? 1 : filter_value;
  endtask

  task automatic set_window(int unsigned period_value, int unsigned tolerance_value);
    apb_write(REG_PERIOD, 32'(period_value));
    apb_write(REG_TOLERANCE, 32'(tolerance_value));
    apb_drain();
  endtask

  task automatic start_pulses(int unsigned period_value, int unsigned first_delay);
    pg_period  = period_value;
    pg_nominal = cycle + first_delay;
    pulses.delete();
    schedule(pg_nominal, pick_width());
    pg_on = 1'b1;
  endtask

  task automatic phase_registers();
    read_all();
    // Unmapped offsets, the ignored address bits, RO writes, PERIOD 0.
    apb_read(12'h040);
    apb_read(12'hFFC);
    apb_read(12'h00B);
    apb_write(12'h040, $urandom);
    apb_write(12'h800, $urandom);
    apb_write(REG_STATUS, $urandom);
    apb_write(REG_DRIFT, $urandom);
    apb_write(REG_DRIFT_MIN, $urandom);
    apb_write(REG_DRIFT_MAX, $urandom);
    apb_write(REG_ACCEPT_CNT, $urandom);
    apb_write(REG_REJECT_CNT, $urandom);
    apb_write(REG_MISS_CNT, $urandom);
    apb_write(REG_DESYNC_CNT, $urandom);
    apb_write(REG_PERIOD, 32'h0);
    // PERIOD's field is 0 and the ignored bits above it are not: refused.
    apb_write(REG_PERIOD, 32'hF000_0000);
    apb_write(REG_PERIOD, 32'hF000_0123);
    apb_write(REG_IRQ_EN, 32'hFFFF_FFFF);
    apb_write(REG_PRESET, 32'h1234_5678);
    apb_write(REG_FILTER, 32'hFFFF_0003);
    apb_write(REG_TOLERANCE | 12'h3, 32'hFFFF_FFFF);
    apb_write(REG_CONFIG, 32'hFFFF_FFFC);
    read_all();
    apb_write(REG_STICKY, '1);
    apb_write(REG_IRQ_EN, '0);
    apb_drain();
    do_reset();
    read_all();
    apb_drain();
  endtask

  // One-shot: glitches one cycle shorter than the filter and equal to it;
  // PRESET written or not; detections while DISARMED are ignored.
  task automatic phase_one_shot(bit falling);
    int unsigned filter_list[5] = '{1, 2, 3, 5, 0};
    set_config(1'b0, falling);
    foreach (filter_list[k]) begin
      set_filter(filter_list[k]);
      // DISARMED: pulses ignored.
      pg_width_min = bench_n;
      pg_width_max = bench_n + 2;
      start_pulses(40, 5);
      wait_cycles(100);
      if ($urandom_range(1, 0)) apb_write(REG_PRESET, $urandom);
      apb_write(REG_IRQ_EN, 32'($urandom_range(31, 0)));
      apb_write(REG_CMD, CMD_ARM);
      pg_width_min = bench_n - 1;
      pg_width_max = bench_n + 1;
      apb_drain();
      wait_state(ST_DISARMED, 2000);
      read_all();
      apb_drain();
      pg_on = 1'b0;
      wait_cycles(bench_n + 10);
    end
  endtask

  // Continuous: jitter inside and outside the window, missing and extra
  // pulses, PRESET and CLEAR while tracking, a second ARM, then STOP.
  task automatic phase_continuous(bit falling, int unsigned period_value,
                                  int unsigned tolerance_value, int unsigned periods);
    set_config(1'b1, falling);
    set_filter($urandom_range(4, 0));
    set_window(period_value, tolerance_value);
    apb_write(REG_IRQ_EN, 32'($urandom_range(31, 0)));
    if ($urandom_range(1, 0)) apb_write(REG_PRESET, $urandom);
    apb_write(REG_CMD, CMD_ARM | ($urandom_range(1, 0) ? CMD_CLEAR : 0));
    apb_drain();
    pg_width_min = bench_n - 1;
    pg_width_max = bench_n + 3;
    pg_jitter = tolerance_value / 2;
    pg_edge = tolerance_value;
    pg_out = tolerance_value + 1 + $urandom_range(1, 0);
    pg_out_pm = 150;
    pg_miss_pm = 100;
    pg_extra_pm = 80;
    start_pulses(period_value, 10);
    for (int k = 0; k < periods; k++) begin
      wait_cycles(period_value);
      case ($urandom_range(
          9, 0
      ))
        0: apb_write(REG_PRESET, $urandom);
        1: apb_write(REG_CMD, CMD_CLEAR);
        2: apb_write(REG_STICKY, 32'($urandom_range(31, 0)));
        3: apb_write(REG_IRQ_EN, 32'($urandom_range(31, 0)));
        4: if ($urandom_range(3, 0) == 0) apb_write(REG_CMD, CMD_ARM);
        5: apb_write(REG_PERIOD, 32'(period_value + 1));
        default: read_all();
      endcase
    end
    apb_drain();
    read_all();
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
    pg_out_pm = 0;
    pg_miss_pm = 0;
    pg_extra_pm = 0;
    pg_on = 1'b0;
  endtask

  // Same-cycle cases of section 10, each with its access phase in the
  // cycle of the event.
  task automatic hook(hook_e kind, string name, logic [11:0] addr, logic [31:0] data,
                      int unsigned limit);
    int unsigned count;
    hook_op = '{1'b1, addr, data};
    hook_name = name;
    hook_kind = kind;
    count = 0;
    while (hook_kind != HOOK_NONE && count < limit) begin
      @(negedge clk);
      count++;
    end
    hook_kind = HOOK_NONE;
    apb_drain();
  endtask

  task automatic phase_same_cycle();
    set_config(1'b1, 1'b0);
    set_filter(2);
    set_window(60, 4);
    apb_write(REG_IRQ_EN, 32'h1F);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pg_width_min = 3;
    pg_width_max = 4;
    pg_jitter = 2;
    pg_edge = 4;
    pg_out = 6;
    pg_out_pm = 300;
    pg_miss_pm = 150;
    pg_extra_pm = 0;
    start_pulses(60, 5);
    hook(HOOK_ACCEPT, "hook_accept_preset", REG_PRESET, $urandom, 2000);
    hook(HOOK_ACCEPT, "hook_accept_clear", REG_CMD, CMD_CLEAR, 2000);
    hook(HOOK_ACCEPT, "hook_accept_w1c", REG_STICKY, 32'h1, 2000);
    hook(HOOK_REJECT, "hook_reject_w1c", REG_STICKY, 32'h2, 4000);
    hook(HOOK_MISS, "hook_miss_w1c", REG_STICKY, 32'h4, 4000);
    hook(HOOK_ACCEPT, "hook_accept_arm", REG_CMD, CMD_ARM, 2000);
    hook(HOOK_ACCEPT, "hook_accept_arm_stop", REG_CMD, CMD_ARM | CMD_STOP, 2000);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    hook(HOOK_MISS, "hook_miss_stop", REG_CMD, CMD_STOP, 4000);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    hook(HOOK_MISS, "hook_miss_arm", REG_CMD, CMD_ARM, 4000);
    hook(HOOK_REJECT, "hook_reject_stop", REG_CMD, CMD_STOP, 4000);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    host_at_decision = 1'b1;
    wait_cycles(400);
    host_at_request = 1'b1;
    wait_cycles(400);
    host_at_decision = 1'b0;
    host_at_request  = 1'b0;
    // One-shot with a falling edge and STOP in the decision cycle.
    set_config(1'b0, 1'b1);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pg_out_pm  = 0;
    pg_miss_pm = 0;
    start_pulses(60, 5);
    hook(HOOK_ACCEPT, "hook_accept_stop", REG_CMD, CMD_STOP, 2000);
    pg_on = 1'b0;
    set_config(1'b0, 1'b0);
  endtask

  // Windows with T >= P (lower bound 1) and T = 0 (one cycle), and at the
  // field limits: the widest tolerance (every pulse inside) and the longest
  // period (every pulse early).
  task automatic phase_window_edges();
    phase_continuous(1'b0, 20, 25, 30);
    phase_continuous(1'b1, 30, 0, 40);
    phase_continuous(1'b0, 16, 8, 40);
    set_config(1'b1, 1'b0);
    set_filter(1);
    set_window(5, 24'hFF_FFFF);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pg_width_min = 1;
    pg_width_max = 3;
    pg_jitter = 3;
    pg_edge = 0;
    start_pulses(37, 5);
    wait_cycles(2000);
    read_all();
    apb_drain();
    set_config(1'b1, 1'b0);
    set_window(28'hFFF_FFFF, 24'h0);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    start_pulses(37, 5);
    wait_cycles(2000);
    read_all();
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
    pg_on = 1'b0;
  endtask

  // Pulses held far longer than the filter: at the longest filter, one
  // cycle short of it and equal to it; and a level held past the count's
  // limit of 2^17 - 1 cycles, which must not be detected again.
  task automatic phase_long_pulses();
    set_config(1'b1, 1'b0);
    set_filter(16'hFFFF);
    set_window(20, 5);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pulses.delete();
    schedule(cycle + 5, 16'hFFFE);
    wait_cycles(16'hFFFE + 100);
    schedule(cycle + 5, 16'hFFFF);
    wait_cycles(16'hFFFF + 100);
    read_all();
    apb_drain();
    set_config(1'b1, 1'b0);
    set_filter(3);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    schedule(cycle + 5, 140_000);
    wait_cycles(140_100);
    read_all();
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
  endtask

  // Desync: tracking, then no pulse while coarse seconds pass; the next
  // accepted pulse clears it.
  task automatic phase_desync();
    set_config(1'b1, 1'b0);
    set_filter(1);
    set_window(200, 20);
    apb_write(REG_IRQ_EN, 32'h8);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pg_width_min = 1;
    pg_width_max = 2;
    pg_jitter = 5;
    pg_edge = 20;
    start_pulses(200, 5);
    wait_cycles(1000);
    pg_on   = 1'b0;
    // Coarse seconds: host loads just before the fine wrap, or time jumps.
    // A STOP holds the count and a new ARM lets it run on; then desync.
    host_pm = CORE_TIME ? 2000 : 0;
    jump_pm = CORE_TIME ? 0 : 2000;
    for (int k = 0; k < 4000 && ref_model.desync_cnt == 0; k++) wait_cycles(10);
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
    wait_cycles(3000);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    for (int k = 0; k < 400 && ref_model.desync_cnt < NB; k++) wait_cycles(100);
    wait_cycles(500);
    read_all();
    apb_write(REG_STICKY, 32'h8);
    apb_drain();
    read_all();
    apb_drain();
    host_pm = 0;
    jump_pm = 0;
    // The missed windows kept the old grid: a new ARM takes the next pulse.
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    start_pulses(200, 5);
    wait_cycles(1000);
    read_all();
    apb_write(REG_CMD, CMD_STOP);
    apb_drain();
    pg_on = 1'b0;
  endtask

  // Drift at the edges of its range and the nearest second across the
  // coarse wrap (bench-driven time only): continuous mode with PRESET_PEND
  // clear, the first pulse after each ARM.
  task automatic arm_one(int unsigned state_after);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    start_pulses(100, 5);
    wait_state(state_after, 500);
    pg_on = 1'b0;
    pulses.delete();
    apb_write(REG_CMD, CMD_STOP);
    read_all();
    apb_drain();
  endtask

  task automatic phase_drift_edges();
    logic [31:0] p_list[6];
    set_config(1'b1, 1'b0);
    set_filter(1);
    set_window(1000, 10);
    arm_one(ST_TRACKING);
    p_list = '{
        32'(SECOND / 2 - 2),
        32'(SECOND / 2 - 3),
        32'(SECOND - 2),
        32'(SECOND - 3),
        32'h0,
        32'(SECOND - 1)
    };
    foreach (p_list[k]) begin
      time_hook = 1'b1;
      time_hook_coarse = k % 2 == 0 ? 32'hFFFF_FFFF : $urandom;
      time_hook_fine = 16'(p_list[k] / DIV);
      time_hook_presc = 10'(p_list[k] % DIV);
      arm_one(ST_TRACKING);
    end
    // Time inputs beyond the time base's range: fine 0xFFFF, prescaler 1023.
    time_hook = 1'b1;
    time_hook_coarse = $urandom;
    time_hook_fine = 16'hFFFF;
    time_hook_presc = 10'h3FF;
    arm_one(ST_TRACKING);
    // One-shot: PRESET whatever PRESET_PEND.
    set_config(1'b0, 1'b0);
    time_hook = 1'b1;
    time_hook_coarse = $urandom;
    time_hook_fine = 16'h0;
    time_hook_presc = 10'h0;
    arm_one(ST_DISARMED);
  endtask

  // Counters up to 0xFFFF: pulses every two cycles, a miss every cycle.
  task automatic phase_saturation();
    set_config(1'b1, 1'b0);
    set_filter(1);
    set_window(2, 1);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    pg_width_min = 1;
    pg_width_max = 1;
    pg_jitter = 0;
    pg_edge = 0;
    start_pulses(2, 3);
    wait_cycles(2 * COUNT_MAX + 200);
    read_all();
    apb_drain();
    set_config(1'b1, 1'b0);
    set_window(1000, 0);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    start_pulses(2, 3);
    wait_cycles(2 * COUNT_MAX + 10000);
    read_all();
    apb_drain();
    set_config(1'b1, 1'b0);
    set_window(1, 0);
    apb_write(REG_CMD, CMD_ARM);
    apb_drain();
    start_pulses(100_000_000, 3);
    wait_cycles(COUNT_MAX + 200);
    read_all();
    apb_write(REG_CMD, CMD_CLEAR);
    read_all();
    apb_drain();
    pg_on = 1'b0;
  endtask

  // Random traffic: any register, any mode, resets in operation.
  task automatic phase_random();
    longint unsigned stop_cycle;
    stop_cycle = cycle + RANDOM_CYCLES;
    host_pm = CORE_TIME ? 30 : 30;
    jump_pm = CORE_TIME ? 0 : 40;
    reset_pm = 20;
    pg_width_min = 0;
    pg_width_max = 4;
    pg_jitter = 4;
    pg_edge = pg_jitter;
    pg_out = 12;
    pg_out_pm = 100;
    pg_miss_pm = 100;
    pg_extra_pm = 50;
    start_pulses(80 + $urandom_range(80, 0), 5);
    while (cycle < stop_cycle) begin
      if (!rst_n) begin
        bench_n = 1;
        pg_on   = 1'b1;
      end
      case ($urandom_range(
          15, 0
      ))
        0: apb_write(REG_CMD, 32'($urandom_range(7, 0)));
        1: apb_write(REG_CMD, CMD_ARM);
        2: begin
          apb_write(REG_CONFIG, {30'b0, sync_idle, 1'($urandom)});
        end
        3: begin
          int unsigned filter_value;
          filter_value = $urandom_range(4, 0);
          apb_write(REG_FILTER, 32'(filter_value));
          if (ref_model.state == ST_DISARMED) bench_n = filter_value == 0 ? 1 : filter_value;
        end
        4: begin
          int unsigned period_value;
          period_value = pg_period + $urandom_range(4, 0) - 2;
          apb_write(REG_PERIOD, $urandom_range(20, 0) == 0 ? 0 : 32'(period_value));
          apb_write(REG_TOLERANCE, 32'($urandom_range(12, 0)));
        end
        5: apb_write(REG_PRESET, $urandom);
        6: apb_write(REG_STICKY, 32'($urandom_range(31, 0)));
        7: apb_write(REG_IRQ_EN, 32'($urandom_range(31, 0)));
        8: apb_write(12'($urandom), $urandom);
        9: apb_read(12'($urandom));
        10: begin
          host_at_decision = $urandom_range(1, 0);
          host_at_request  = !host_at_decision;
        end
        default: apb_read(12'(4 * $urandom_range(NUM_REGS - 1, 0)));
      endcase
      apb_drain();
      wait_cycles($urandom_range(60, 1));
    end
    host_pm  = 0;
    jump_pm  = 0;
    reset_pm = 0;
    pg_on    = 1'b0;
  endtask

  task automatic require(string what);
    if (!seen.exists(what)) begin
      mismatches++;
      $display("FAIL tb_tsync %s: case never exercised: %s", NAME, what);
    end
  endtask

  initial begin
    string report;
    int unsigned seed_offset;
    // +tsync_seed=N moves both environments to other fixed seeds.
    seed_offset = 0;
    void'($value$plusargs("tsync_seed=%d", seed_offset));
    void'($urandom(SEED + 1000 * seed_offset));
    done = 1'b0;
    wait_cycles(4);
    phase_registers();
    phase_one_shot(1'b0);
    phase_one_shot(1'b1);
    phase_continuous(1'b0, 120, 8, 60);
    phase_continuous(1'b1, 90, 3, 60);
    phase_window_edges();
    phase_same_cycle();
    phase_desync();
    if (!CORE_TIME) phase_drift_edges();
    if (SATURATE) phase_saturation();
    if (SATURATE) phase_long_pulses();
    phase_random();
    wait_cycles(20);
    report = "";
    foreach (seen[what]) report = {report, $sformatf(" %s=%0d", what, seen[what])};
    $display("tb_tsync %s: %0d cycles, FINE_DIV %0d, NB_SECOND_DESYNC %0d;%s", NAME, cycle, DIV,
             NB, report);
    $display(
        "MEASURE tsync_load_latency %s: %0d loads, %0d .. %0d edges after the sync_i change (N + 3)",
        NAME, latency_count, latency_min, latency_max);
    if (latency_count == 0) begin
      mismatches++;
      $display("FAIL tb_tsync %s: no sync load measured", NAME);
    end
    require("accepted_one_shot");
    require("accepted_continuous");
    require("accepted_falling_edge");
    require("tracking");
    require("rejected");
    require("missed");
    require("detect_ignored");
    require("glitch_filter_minus_1");
    require("pulse_equal_filter");
    require("pulse_skipped");
    require("desync_set");
    require("desync_cleared");
    require("host_load_at_decision");
    require("host_load_at_request");
    require("drift_positive");
    require("drift_negative");
    require("load_preset");
    require("one_shot_preset_written");
    require("one_shot_preset_not_written");
    require("load_nearest");
    require("pslverr");
    require("irq");
    require("reset");
    require("hook_accept_preset");
    require("hook_accept_clear");
    require("hook_accept_w1c");
    require("hook_reject_w1c");
    require("hook_miss_w1c");
    require("hook_accept_arm");
    require("hook_accept_arm_stop");
    require("hook_accept_stop");
    require("hook_miss_stop");
    require("hook_miss_arm");
    require("hook_reject_stop");
    require("accept_window_last_cycle");
    require("accept_window_first_cycle");
    require("reject_one_cycle_early");
    require("second_counted");
    require("second_counted_armed");
    require("second_held_disarmed");
    if (!CORE_TIME) begin
      require("drift_half_second");
      require("accepted_with_second");
      require("time_hook");
    end
    if (SATURATE) begin
      require("accept_saturated");
      require("reject_saturated");
      require("miss_saturated");
    end
    if (mismatches != 0) begin
      $display("FAIL tb_tsync %s: %0d mismatches", NAME, mismatches);
      $fatal(1, "tb_tsync %s failed", NAME);
    end
    done = 1'b1;
  end

endmodule

module tb_tsync;
  logic clk;
  logic done_core;
  logic done_free;

  tb_unit_shell #(
      .NAME("tb_tsync"),
      .WATCHDOG_CYCLES(3_000_000)
  ) u_shell (
      .clk(clk),
      .done_a(done_core),
      .done_b(done_free)
  );

  // With elver_timebase at FINE_DIV 4 (a coarse second in 262,144 cycles,
  // host loads near the fine wrap bring them sooner) and desync after 3.
  tb_tsync_env #(
      .NAME("core_time"),
      .DIV(4),
      .NB(3),
      .SEED(41),
      .CORE_TIME(1'b1),
      .SATURATE(1'b0)
  ) env_core (
      .clk (clk),
      .done(done_core)
  );

  // Bench-driven time inputs at the default FINE_DIV and NB_SECOND_DESYNC:
  // drift over its whole range, seconds from jumps, counter saturation.
  tb_tsync_env #(
      .NAME("free_time"),
      .DIV(750),
      .NB(60),
      .SEED(42),
      .CORE_TIME(1'b0),
      .SATURATE(1'b1)
  ) env_free (
      .clk (clk),
      .done(done_free)
  );

endmodule
