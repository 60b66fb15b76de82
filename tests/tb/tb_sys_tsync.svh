// Time-sync scenarios of tb_sys: pulses on sync_i, registers over APB
// (region 0x2000), and a reference of the time-sync page (sections 3 to 9)
// that takes the model's time registers and the design's host_load and
// predicts the time-load port's load, every register, tsync_irq_o and
// tsync_desync_o. The model, fed the design's load, predicts the sequencer.

localparam logic [15:0] TS_BASE = 16'h2000;
localparam logic [11:0] TS_CONFIG = 12'h00;
localparam logic [11:0] TS_CMD = 12'h04;
localparam logic [11:0] TS_STATUS = 12'h08;
localparam logic [11:0] TS_FILTER = 12'h0C;
localparam logic [11:0] TS_PERIOD = 12'h10;
localparam logic [11:0] TS_TOLERANCE = 12'h14;
localparam logic [11:0] TS_PRESET = 12'h18;
localparam logic [11:0] TS_STICKY = 12'h1C;
localparam logic [11:0] TS_IRQ_EN = 12'h20;
localparam logic [11:0] TS_DRIFT = 12'h24;
localparam logic [11:0] TS_DRIFT_MIN = 12'h28;
localparam logic [11:0] TS_DRIFT_MAX = 12'h2C;
localparam logic [11:0] TS_ACCEPT_CNT = 12'h30;
localparam logic [11:0] TS_REJECT_CNT = 12'h34;
localparam logic [11:0] TS_MISS_CNT = 12'h38;
localparam logic [11:0] TS_DESYNC_CNT = 12'h3C;
localparam logic [1:0] TS_DISARMED = 2'd0;
localparam logic [1:0] TS_ARMED = 2'd1;
localparam logic [1:0] TS_TRACKING = 2'd2;
localparam int unsigned TS_ACCEPTED = 0;
localparam int unsigned TS_REJECTED = 1;
localparam int unsigned TS_MISSED = 2;
localparam int unsigned TS_DESYNC = 3;
localparam int unsigned TS_LOAD_LOST = 4;
localparam int TS_FINE_DIV = 750;
localparam longint TS_SECOND = 65536 * 750;
// The system top's TSYNC_NB_SECOND_DESYNC_P at its default.
localparam int TS_NB_DESYNC = 60;
localparam int TS_H_MAX = (1 << 17) - 1;

// ------------------------------------------------- sync_i synchronizer
// The two flops of elver_sync (reset 0) as the design samples the pin.
logic ts_ff1 = 1'b0;
logic ts_ff2 = 1'b0;
always @(posedge clk) begin
  if (!rst_n) begin
    ts_ff1 = 1'b0;
    ts_ff2 = 1'b0;
  end else begin
    ts_ff2 = ts_ff1;
    ts_ff1 = sync_pin;
  end
end

// ----------------------------------------------------------- reference
bit                 ts_ref_on = 1'b0;
logic               tsr_mode;
logic               tsr_edge;
logic        [15:0] tsr_filter;
logic        [27:0] tsr_period;
logic        [23:0] tsr_tol;
logic        [31:0] tsr_preset;
logic               tsr_pend;
logic        [ 4:0] tsr_sticky;
logic        [ 4:0] tsr_irq_en;
logic        [ 1:0] tsr_state;
longint             tsr_e;
int                 tsr_h;
logic        [31:0] tsr_drift;
logic        [31:0] tsr_dmin;
logic        [31:0] tsr_dmax;
logic               tsr_dvalid;
logic        [15:0] tsr_acc;
logic        [15:0] tsr_rej;
logic        [15:0] tsr_miss;
logic        [15:0] tsr_dcnt;
logic               tsr_desync;
logic               tsr_load;
logic        [31:0] tsr_coarse;
logic               tsr_irq;
logic               tsr_setup_q;
logic               tsr_setup_disarmed_q;
// Events seen, and the cycles of the last load and TSTAMP coarse push.
int unsigned        ts_accepts;
int unsigned        ts_rejects;
int unsigned        ts_misses;
int unsigned        ts_loads;
int unsigned        ts_lost_decision;
int unsigned        ts_lost_load;
int unsigned        ts_desyncs;
// Accepted pulses that met an APB action in their decision cycle: CLEAR,
// PRESET write, W1C of ACCEPTED, ARM or STOP.
int unsigned        ts_same_cycle        [5];
int unsigned        ts_load_cycle;
int unsigned        ts_coarse_push_cycle;

task automatic ts_ref_reset();
  tsr_mode = 1'b0;
  tsr_edge = 1'b0;
  tsr_filter = 16'd1;
  tsr_period = 28'h2EE0000;
  tsr_tol = 24'h1000;
  tsr_preset = '0;
  tsr_pend = 1'b0;
  tsr_sticky = '0;
  tsr_irq_en = '0;
  tsr_state = TS_DISARMED;
  tsr_e = 0;
  tsr_h = 0;
  tsr_drift = '0;
  tsr_dmin = '0;
  tsr_dmax = '0;
  tsr_dvalid = 1'b0;
  tsr_acc = '0;
  tsr_rej = '0;
  tsr_miss = '0;
  tsr_dcnt = '0;
  tsr_desync = 1'b0;
  tsr_load = 1'b0;
  tsr_coarse = '0;
  tsr_irq = 1'b0;
  tsr_setup_q = 1'b0;
  tsr_setup_disarmed_q = 1'b0;
endtask

function automatic logic [15:0] ts_inc(input logic [15:0] count);
  return count == 16'hFFFF ? count : count + 16'd1;
endfunction

function automatic logic [31:0] ts_ref_read(input logic [11:0] offset, output bit err);
  err = 1'b0;
  case ({
    offset[11:2], 2'b00
  })
    TS_CONFIG: return {30'd0, tsr_edge, tsr_mode};
    TS_CMD: return 32'd0;
    TS_STATUS: return {26'd0, tsr_dvalid, ts_ff2, tsr_desync, tsr_pend, tsr_state};
    TS_FILTER: return 32'(tsr_filter);
    TS_PERIOD: return 32'(tsr_period);
    TS_TOLERANCE: return 32'(tsr_tol);
    TS_PRESET: return tsr_preset;
    TS_STICKY: return 32'(tsr_sticky);
    TS_IRQ_EN: return 32'(tsr_irq_en);
    TS_DRIFT: return tsr_drift;
    TS_DRIFT_MIN: return tsr_dvalid ? tsr_dmin : 32'd0;
    TS_DRIFT_MAX: return tsr_dvalid ? tsr_dmax : 32'd0;
    TS_ACCEPT_CNT: return 32'(tsr_acc);
    TS_REJECT_CNT: return 32'(tsr_rej);
    TS_MISS_CNT: return 32'(tsr_miss);
    TS_DESYNC_CNT: return 32'(tsr_dcnt);
    default: begin
      err = 1'b1;
      return 32'd0;
    end
  endcase
endfunction

// One cycle of the time sync: checks this cycle's outputs, then takes the
// pulse, the time base and the APB access of this cycle to the next.
task automatic ts_ref_cycle();
  logic [31:0] coarse;
  int fine;
  int presc;
  bit host_load;
  bit active;
  int filter_n;
  bit detect;
  bit in_window;
  bit accepted;
  bit rejected;
  bit missed;
  bit second;
  bit setup;
  bit access;
  bit write;
  logic [11:0] offset;
  logic [31:0] wdata;
  bit cmd_arm;
  bit cmd_stop;
  bit cmd_clear;
  logic [4:0] sticky_set;
  logic [4:0] sticky_w1c;
  longint low_bound;
  longint high_bound;
  logic [31:0] drift;
  logic [31:0] nearest;
  logic [1:0] state_next;
  bit irq_next;
  if (!rst_n) begin
    ts_ref_reset();
    return;
  end
  if (u_dut.tload_bus.load !== tsr_load || u_dut.tload_bus.load_coarse !== tsr_coarse
        || u_dut.tload_bus.load_fine !== 16'd0)
    fail_stop($sformatf(
              "time-load port load %b coarse %h fine %h, time-sync reference load %b coarse %h",
              u_dut.tload_bus.load,
              u_dut.tload_bus.load_coarse,
              u_dut.tload_bus.load_fine,
              tsr_load,
              tsr_coarse
              ));
  if (tsync_irq !== tsr_irq)
    fail_stop($sformatf("tsync_irq_o %b, time-sync reference %b", tsync_irq, tsr_irq));
  if (tsync_desync !== tsr_desync)
    fail_stop($sformatf("tsync_desync_o %b, time-sync reference %b", tsync_desync, tsr_desync));
  if (tsr_load) ts_load_cycle = cycle + 1;
  if (exp_push != 0 && exp_tag == int'(TAG_TS_COARSE)) ts_coarse_push_cycle = cycle;
  // Time base of this cycle (the model's; the design's equals it) and the
  // host load acting in it.
  coarse = 32'(elver_model_coarse());
  fine = elver_model_fine();
  presc = elver_model_presc();
  host_load = u_dut.tload_bus.host_load;
  // APB of this cycle (region 0x2).
  setup = apb_psel && !apb_penable && apb_paddr[15:12] == TS_BASE[15:12];
  access = apb_psel && apb_penable && tsr_setup_q && apb_paddr[15:12] == TS_BASE[15:12];
  write = 1'b0;
  offset = {apb_paddr[11:2], 2'b00};
  wdata = apb_pwdata;
  if (setup) begin
    bit err;
    logic [31:0] value;
    value = ts_ref_read(offset, err);
    if (apb_pwrite) begin
      if (offset == TS_STATUS || offset >= TS_DRIFT) err = 1'b1;
      if ((offset == TS_CONFIG || offset == TS_FILTER || offset == TS_PERIOD
            || offset == TS_TOLERANCE) && tsr_state != TS_DISARMED)
        err = 1'b1;
      if (offset == TS_PERIOD && apb_pwdata[27:0] == 28'd0) err = 1'b1;
      value = 32'd0;
    end
    apb_expect_data = value;
    apb_expect_err = err;
    apb_expect_set = 1'b1;
    tsr_setup_disarmed_q = !err;
  end
  if (access && apb_pwrite && tsr_setup_disarmed_q) write = 1'b1;
  tsr_setup_q = setup;
  cmd_arm = write && offset == TS_CMD && wdata[0];
  cmd_stop = write && offset == TS_CMD && wdata[1];
  cmd_clear = write && offset == TS_CMD && wdata[2];
  sticky_w1c = (write && offset == TS_STICKY) ? wdata[4:0] : 5'd0;
  // Pulse detection (section 4).
  active = ts_ff2 ^ tsr_edge;
  tsr_h = active ? (tsr_h < TS_H_MAX ? tsr_h + 1 : tsr_h) : 0;
  filter_n = tsr_filter == 16'd0 ? 1 : int'(tsr_filter);
  detect = tsr_h == filter_n;
  // Window (section 7).
  low_bound = longint'(tsr_tol) >= longint'(tsr_period) ? 1 :
        longint'(tsr_period) - longint'(tsr_tol);
  high_bound = longint'(tsr_period) + longint'(tsr_tol);
  in_window = tsr_e >= low_bound && tsr_e <= high_bound;
  accepted = detect && (tsr_state == TS_ARMED || (tsr_state == TS_TRACKING && in_window));
  rejected = detect && tsr_state == TS_TRACKING && !in_window;
  missed = !detect && tsr_state == TS_TRACKING && tsr_e == high_bound;
  sticky_set = '0;
  // Load value and drift (section 6).
  begin
    longint q;
    q = longint'(fine) * TS_FINE_DIV + presc + 2;
    if (q < TS_SECOND / 2) begin
      drift   = 32'(q);
      nearest = coarse;
    end else begin
      drift   = 32'(q - TS_SECOND);
      nearest = coarse + 32'd1;
    end
  end
  // A coarse second of the time base's own carry (section 8).
  second = fine == 16'hFFFF && presc == TS_FINE_DIV - 1 && !host_load && !tsr_load;
  // Load lost to a host LOAD_TIME in the decision cycle or the load cycle.
  if (tsr_load && host_load) begin
    sticky_set[TS_LOAD_LOST] = 1'b1;
    ts_lost_load++;
  end
  if (cmd_clear) begin
    tsr_acc = '0;
    tsr_rej = '0;
    tsr_miss = '0;
    tsr_dmin = '0;
    tsr_dmax = '0;
    tsr_dvalid = 1'b0;
  end
  tsr_load = 1'b0;
  if (accepted) begin
    ts_accepts++;
    if (cmd_clear) ts_same_cycle[0]++;
    if (write && offset == TS_PRESET) ts_same_cycle[1]++;
    if (sticky_w1c[TS_ACCEPTED]) ts_same_cycle[2]++;
    if (cmd_arm && !cmd_stop) ts_same_cycle[3]++;
    if (cmd_stop) ts_same_cycle[4]++;
    if (host_load) begin
      sticky_set[TS_LOAD_LOST] = 1'b1;
      ts_lost_decision++;
    end else begin
      tsr_load   = 1'b1;
      tsr_coarse = (!tsr_mode || tsr_pend) ? tsr_preset : nearest;
      ts_loads++;
    end
    tsr_drift = drift;
    if (!tsr_dvalid) begin
      tsr_dmin   = drift;
      tsr_dmax   = drift;
      tsr_dvalid = 1'b1;
    end else begin
      if ($signed(drift) < $signed(tsr_dmin)) tsr_dmin = drift;
      if ($signed(drift) > $signed(tsr_dmax)) tsr_dmax = drift;
    end
    tsr_pend = 1'b0;
    tsr_acc = ts_inc(tsr_acc);
    sticky_set[TS_ACCEPTED] = 1'b1;
  end
  if (rejected) begin
    ts_rejects++;
    tsr_rej = ts_inc(tsr_rej);
    sticky_set[TS_REJECTED] = 1'b1;
  end
  if (missed) begin
    ts_misses++;
    tsr_miss = ts_inc(tsr_miss);
    sticky_set[TS_MISSED] = 1'b1;
  end
  // Desync count (section 8).
  if (accepted) begin
    tsr_dcnt   = '0;
    tsr_desync = 1'b0;
  end else if (tsr_state != TS_DISARMED && second && int'(tsr_dcnt) < TS_NB_DESYNC) begin
    tsr_dcnt = tsr_dcnt + 16'd1;
    if (int'(tsr_dcnt) == TS_NB_DESYNC) begin
      sticky_set[TS_DESYNC] = 1'b1;
      tsr_desync = 1'b1;
      ts_desyncs++;
    end
  end
  // Window counter and state (section 5).
  if (accepted) tsr_e = 1;
  else if (missed) tsr_e = longint'(tsr_tol) + 1;
  else if (tsr_state == TS_TRACKING) tsr_e = tsr_e + 1;
  else tsr_e = 0;
  state_next = tsr_state;
  if (cmd_stop) state_next = TS_DISARMED;
  else if (cmd_arm) state_next = TS_ARMED;
  else if (accepted) state_next = tsr_mode ? TS_TRACKING : TS_DISARMED;
  // The interrupt of the next cycle follows this cycle's flags.
  irq_next = |(tsr_sticky & tsr_irq_en);
  tsr_sticky = (tsr_sticky & ~sticky_w1c) | sticky_set;
  tsr_irq = irq_next;
  tsr_state = state_next;
  // Register writes, on the edge that ends the access phase.
  if (write) begin
    case (offset)
      TS_CONFIG: begin
        tsr_mode = wdata[0];
        tsr_edge = wdata[1];
      end
      TS_FILTER: tsr_filter = wdata[15:0];
      TS_PERIOD: tsr_period = wdata[27:0];
      TS_TOLERANCE: tsr_tol = wdata[23:0];
      TS_PRESET: begin
        tsr_preset = wdata;
        tsr_pend   = 1'b1;
      end
      TS_IRQ_EN: tsr_irq_en = wdata[4:0];
      default: ;
    endcase
  end
endtask

always @(negedge clk) begin
  #(REF_DELAY);
  if (ts_ref_on) ts_ref_cycle();
end

// ----------------------------------------------------------- helpers
task automatic ts_start();
  companion_start();
  ts_ref_reset();
  ts_accepts = 0;
  ts_rejects = 0;
  ts_misses = 0;
  ts_loads = 0;
  ts_lost_decision = 0;
  ts_lost_load = 0;
  ts_desyncs = 0;
  foreach (ts_same_cycle[i]) ts_same_cycle[i] = 0;
  ts_ref_on = 1'b1;
endtask

task automatic ts_write(input logic [11:0] offset, input logic [31:0] value);
  apb_write(TS_BASE + 16'(offset), value);
endtask

task automatic ts_read_all();
  logic [31:0] rdata;
  for (int offset = 0; offset <= 'h3C; offset += 4)
    apb_read_expect(TS_BASE + 16'(offset), $sformatf("time sync 0x%02h", offset), rdata);
endtask

// A pulse on sync_i, high for width cycles from the next falling edge.
task automatic ts_pulse(input int unsigned width);
  @(negedge clk);
  sync_pin = 1'b1;
  wait_cycles(width);
  sync_pin = 1'b0;
endtask

// A pulse whose rise is in the given cycle (the falling clock edge of it).
task automatic ts_pulse_at(input int unsigned rise_cycle, input int unsigned width);
  @(negedge clk);
  while (cycle < rise_cycle) @(negedge clk);
  if (cycle != rise_cycle) fail($sformatf("sync pulse for cycle %0d missed", rise_cycle));
  sync_pin = 1'b1;
  wait_cycles(width);
  sync_pin = 1'b0;
endtask

task automatic ts_load_time(input logic [31:0] coarse, input logic [15:0] fine);
  byte unsigned tx[$];
  byte unsigned rx[$];
  tx = '{
      CMD_LOAD_TIME,
      coarse[31:24],
      coarse[23:16],
      coarse[15:8],
      coarse[7:0],
      fine[15:8],
      fine[7:0]
  };
  spi.frame(tx, rx);
endtask

// The last TSTAMP pair and sample record pushed, from the records the
// model predicted (each compared with the design's push on its cycle).
function automatic logic [35:0] ts_last_record(input int unsigned tag);
  for (int i = model_records.size() - 1; i >= 0; i--)
  if (model_records[i][35:32] == 4'(tag)) return model_records[i];
  return '1;
endfunction

// ------------------------------------------------------------ scenarios
// Continuous mode with a short period: pulses inside the window, early
// (rejected), missing windows, at both window edges and glitches shorter
// than the filter, while a program samples, stamps and waits on fine
// times that the loads move back, with a host LOAD_TIME now and then.
task automatic scn_tsync_track();
  localparam int unsigned PERIOD = 3000;
  localparam int unsigned TOL = 150;
  logic [23:0] words[$];
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  ts_start();
  ts_write(TS_FILTER, 32'd2);
  ts_write(TS_PERIOD, PERIOD);
  ts_write(TS_TOLERANCE, TOL);
  ts_write(TS_CONFIG, 32'h1);
  ts_write(TS_IRQ_EN, 32'h1F);
  ts_write(TS_PRESET, 32'h0000_1000);
  // A write of PERIOD 0 is refused; RWI writes are refused once armed.
  begin
    logic [31:0] rdata;
    bit err;
    apb(1'b1, TS_BASE + 16'(TS_PERIOD), 32'h0, rdata, err);
    if (!err) fail("PERIOD 0 was not refused");
    ts_write(TS_CMD, 32'h1);
    apb(1'b1, TS_BASE + 16'(TS_TOLERANCE), 32'd7, rdata, err);
    if (!err) fail("a TOLERANCE write while ARMED was not refused");
  end
  // SEL CH1; LOOP 60000: SAMPLE; TSTAMP; WAIT_TIME 2; WAIT 40; ENDLOOP;
  // HALT, stopped by ABORT once the pulse plan has run.
  words = '{
      24'h400001,
      24'hC5EA60,
      24'h500000,
      24'h900001,
      24'h300002,
      24'h100028,
      24'hA00000,
      24'h900000
  };
  companion_program(words);
  spi.command(CMD_RUN);
  begin
    int unsigned reference;
    int kind;
    // First pulse (ARMED, no window); the reference is the rise cycle of
    // the last accepted pulse.
    ts_pulse(3);
    reference = cycle - 3;
    for (int k = 0; k < 14; k++) begin
      kind = k < 6 ? k : $urandom_range(5);
      case (kind)
        0: begin  // inside the window
          ts_pulse_at(reference + PERIOD + $urandom_range(2 * TOL) - TOL, 3);
          reference = cycle - 3;
        end
        1: begin  // first cycle of the window
          ts_pulse_at(reference + PERIOD - TOL, 4);
          reference = cycle - 4;
        end
        2: begin  // last cycle of the window
          ts_pulse_at(reference + PERIOD + TOL, 3);
          reference = cycle - 3;
        end
        3: begin  // early: rejected, then one inside
          ts_pulse_at(reference + PERIOD - TOL - 1 - $urandom_range(300), 3);
          ts_pulse_at(reference + PERIOD + $urandom_range(TOL), 3);
          reference = cycle - 3;
        end
        4: begin  // one window missed, then inside the next
          ts_pulse_at(reference + 2 * PERIOD + $urandom_range(2 * TOL) - TOL, 3);
          reference = cycle - 3;
        end
        default: begin  // a glitch of one cycle, shorter than the filter
          ts_pulse_at(reference + PERIOD / 2, 1);
          ts_pulse_at(reference + PERIOD + $urandom_range(TOL), 5);
          reference = cycle - 5;
        end
      endcase
      if (k == 8) ts_load_time(32'h0000_0042, 16'h0003);
    end
  end
  if (!running) fail("the program ended before the pulse plan");
  spi.command(CMD_ABORT);
  wait_not_running();
  ts_read_all();
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_ABORTED)) fail($sformatf("state %0d, ABORTED expected", st[0]));
  if (ts_accepts < 12 || ts_rejects < 1 || ts_misses < 1)
    fail($sformatf(
         "accepted %0d, rejected %0d, missed %0d: the pulse plan did not run",
         ts_accepts,
         ts_rejects,
         ts_misses
         ));
  // Clear the flags and the counters, then disarm.
  ts_write(TS_STICKY, 32'h1F);
  ts_write(TS_CMD, 32'h4);
  ts_write(TS_CMD, 32'h2);
  ts_read_all();
endtask

// One-shot loads moving a WAIT_TIME target: forward past it (LATE),
// backward before it (waits for the new match); loads on the issue edge of
// a TSTAMP and of a SAMPLE, and one edge after a TSTAMP's.
task automatic scn_tsync_jumps();
  logic [23:0] words[$];
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  logic [35:0] record;
  ts_start();
  ts_write(TS_FILTER, 32'd1);
  ts_write(TS_IRQ_EN, 32'h01);
  // Forward: fine 0xFFE0, WAIT_TIME 0xFFF0; a load to 7:0 passes it.
  ts_write(TS_PRESET, 32'h0000_0007);
  ts_write(TS_CMD, 32'h1);
  words = '{24'h30FFF0, 24'h900001, 24'h900000};
  companion_program(words);
  ts_load_time(32'h0000_0005, 16'hFFE0);
  spi.command(CMD_RUN);
  wait_cycles(1500);
  if (!running) fail("WAIT_TIME 0xFFF0 ended before the load");
  ts_pulse(2);
  wait_not_running();
  companion_status(st, sm);
  if (!st[3][FLAG_LATE]) fail("a load past the WAIT_TIME target did not set LATE");
  record = ts_last_record(TAG_TS_COARSE);
  if (record[31:0] !== 32'h0000_0007)
    fail($sformatf("TSTAMP coarse %h after the load, 7 expected", record[31:0]));
  // Backward: fine 0x0010, WAIT_TIME 0x0014; a load to 7:0 before the
  // target: the wait goes on to the new match, not LATE.
  ts_write(TS_CMD, 32'h1);
  words = '{24'h300014, 24'h900001, 24'h900000};
  companion_program(words);
  ts_load_time(32'h0000_0005, 16'h0010);
  spi.command(CMD_RUN);
  wait_cycles(1500);
  ts_pulse(2);
  wait_not_running();
  companion_status(st, sm);
  if (st[3][FLAG_LATE]) fail("a load back before the WAIT_TIME target set LATE");
  record = ts_last_record(TAG_TS_COARSE);
  if (record[31:0] !== 32'h0000_0007) fail("TSTAMP coarse after the backward load, 7 expected");
  // The wait ends on the edge on which fine takes 0x14; TSTAMP issues one
  // edge later, at prescaler 1.
  record = ts_last_record(TAG_TS_FINE);
  if (record[31:0] !== {16'h0014, 6'd0, 10'd1})
    fail($sformatf("TSTAMP fine record %h after the wait, 0x00140001 expected", record[31:0]));
  // Loads aimed at issue edges: SEL CH0; WAIT_TRIG; TSTAMP; WAIT_TRIG;
  // SAMPLE; WAIT_TRIG; TSTAMP; HALT. A trigger rise one cycle after the
  // sync rise makes the next instruction issue on the load edge (N = 1).
  words = '{
      24'h400000,
      24'h200000,
      24'h900001,
      24'h200000,
      24'h500000,
      24'h200000,
      24'h900001,
      24'h900000
  };
  companion_program(words);
  ts_load_time(32'h0000_0005, 16'h0100);
  spi.command(CMD_RUN);
  for (int step = 0; step < 3; step++) begin
    ts_write(TS_PRESET, 32'h11 + 32'(step));
    ts_write(TS_CMD, 32'h1);
    wait_cycles(20);
    @(negedge clk);
    sync_pin = 1'b1;
    // The third: trigger with the sync rise, TSTAMP one edge before the load.
    if (step == 2) trig = 1'b1;
    @(negedge clk);
    trig = 1'b1;
    wait_cycles(4);
    sync_pin = 1'b0;
    trig = 1'b0;
    wait_cycles(40);
    case (step)
      0: begin
        if (ts_coarse_push_cycle != ts_load_cycle)
          fail($sformatf(
               "TSTAMP issued in cycle %0d, the load in cycle %0d",
               ts_coarse_push_cycle,
               ts_load_cycle
               ));
        record = ts_last_record(TAG_TS_COARSE);
        if (record[31:0] !== 32'h11)
          fail("TSTAMP on the load edge did not record the loaded coarse");
        record = ts_last_record(TAG_TS_FINE);
        if (record[31:0] !== 32'h0) fail("TSTAMP on the load edge did not record fine 0");
      end
      1: begin
        record = ts_last_record(0);
        if (record[31:16] !== 16'h0)
          fail($sformatf("SAMPLE on the load edge recorded fine %h", record[31:16]));
      end
      default: begin
        if (ts_coarse_push_cycle + 1 != ts_load_cycle)
          fail($sformatf(
               "TSTAMP issued in cycle %0d, the load in cycle %0d",
               ts_coarse_push_cycle,
               ts_load_cycle
               ));
        record = ts_last_record(TAG_TS_COARSE);
        if (record[31:0] !== 32'h12)
          fail("TSTAMP one edge before the load did not record the old coarse");
      end
    endcase
  end
  wait_not_running();
  ts_read_all();
  if (ts_loads != 5) fail($sformatf("%0d sync loads, 5 expected", ts_loads));
endtask

// A host LOAD_TIME on the same edge as a sync load, and one in the
// decision cycle: the host wins, LOAD_LOST (time-sync page, section 6).
task automatic scn_tsync_load_lost();
  logic [31:0] rdata;
  ts_start();
  ts_write(TS_FILTER, 32'd1);
  ts_write(TS_IRQ_EN, 32'h10);
  ts_write(TS_PRESET, 32'h0000_0077);
  for (int late = 0; late < 2; late++) begin
    ts_write(TS_CMD, 32'h1);
    fork
      ts_load_time(32'h0000_0123 + 32'(late), 16'h4567);
      begin
        // The sync pulse's first sample falls with that of the 56th SCK
        // rise (the LOAD_TIME's last bit), or one cycle later.
        @(negedge u_spi.cs_n);
        repeat (56) @(posedge u_spi.sck);
        if (late == 1) #(CLK_PS);
        sync_pin = 1'b1;
        wait_cycles(3);
        sync_pin = 1'b0;
      end
    join
    wait_cycles(10);
    apb_read_expect(TS_BASE + 16'(TS_STICKY), "STICKY", rdata);
    if (!rdata[TS_LOAD_LOST]) fail("LOAD_LOST not set by a host load against a sync load");
    if (!tsync_irq) fail("tsync_irq_o low with LOAD_LOST enabled");
    ts_write(TS_STICKY, 32'h10);
  end
  if (ts_lost_load != 1 || ts_lost_decision != 1)
    fail($sformatf(
         "host loads: %0d in the load cycle, %0d in the decision cycle, 1 each expected",
         ts_lost_load,
         ts_lost_decision
         ));
  ts_read_all();
endtask

// Desync after NB_SECOND_DESYNC coarse carries with no accepted pulse:
// each carry comes 750 cycles after a host LOAD_TIME to fine 0xFFFF.
task automatic scn_tsync_desync();
  logic [31:0] rdata;
  ts_start();
  ts_write(TS_IRQ_EN, 32'h08);
  ts_write(TS_CONFIG, 32'h1);
  ts_write(TS_CMD, 32'h1);
  for (int second = 0; second < TS_NB_DESYNC + 2; second++) begin
    ts_load_time(32'(second), 16'hFFFF);
    wait_cycles(TS_FINE_DIV + 20);
    if ((second + 1 < TS_NB_DESYNC) && tsync_desync) fail("desync before NB seconds");
  end
  if (!tsync_desync || ts_desyncs != 1) fail("no desync after NB seconds");
  apb_read_expect(TS_BASE + 16'(TS_DESYNC_CNT), "DESYNC_CNT", rdata);
  ts_pulse(2);
  wait_cycles(5);
  if (tsync_desync) fail("desync_o still high after an accepted pulse");
  ts_read_all();
endtask

// APB actions in the decision cycle of an accepted pulse (time-sync page,
// section 10): CLEAR (clear first, then the pulse), a PRESET write (the old
// PRESET loads, PRESET_PEND set after), a W1C of ACCEPTED (the flag stays),
// ARM in TRACKING and STOP in ARMED (the pulse is judged by the current
// state and loads; the write sets the next state). With FILTER 1 a pulse
// rising in cycle X is decided in cycle X + 2.
task automatic scn_tsync_same_cycle();
  localparam int unsigned PERIOD = 2000;
  logic [31:0] rdata;
  logic [11:0] offsets[5];
  logic [31:0] values[5];
  int unsigned reference;
  ts_start();
  ts_write(TS_FILTER, 32'd1);
  ts_write(TS_PERIOD, PERIOD);
  ts_write(TS_TOLERANCE, 32'd100);
  ts_write(TS_CONFIG, 32'h1);
  ts_write(TS_IRQ_EN, 32'h1F);
  ts_write(TS_CMD, 32'h1);
  ts_pulse(2);
  reference = cycle - 2;
  ts_pulse_at(reference + PERIOD, 2);
  reference = cycle - 2;
  offsets = '{TS_CMD, TS_PRESET, TS_STICKY, TS_CMD, TS_CMD};
  values = '{32'h4, 32'h0000_0900, 32'h1, 32'h1, 32'h2};
  for (int step = 0; step < 5; step++) begin
    // After ARM the block is ARMED: the next pulse has no window.
    fork
      ts_pulse_at(reference + PERIOD, 2);
      apb_write_at(TS_BASE + 16'(offsets[step]), values[step], reference + PERIOD + 2);
    join
    reference = reference + PERIOD;
    wait_cycles(5);
    ts_read_all();
    case (step)
      0: begin
        apb_read_expect(TS_BASE + 16'(TS_ACCEPT_CNT), "ACCEPT_CNT", rdata);
        if (rdata !== 32'd1) fail($sformatf("ACCEPT_CNT %0d after CLEAR with a pulse", rdata));
      end
      1: begin
        apb_read_expect(TS_BASE + 16'(TS_STATUS), "STATUS", rdata);
        if (!rdata[2]) fail("PRESET_PEND clear after a PRESET write with a pulse");
      end
      2: begin
        apb_read_expect(TS_BASE + 16'(TS_STICKY), "STICKY", rdata);
        if (!rdata[TS_ACCEPTED]) fail("ACCEPTED cleared by a W1C with a pulse");
      end
      3: begin
        apb_read_expect(TS_BASE + 16'(TS_STATUS), "STATUS", rdata);
        if (rdata[1:0] !== TS_ARMED) fail("not ARMED after ARM with a pulse");
      end
      default: begin
        apb_read_expect(TS_BASE + 16'(TS_STATUS), "STATUS", rdata);
        if (rdata[1:0] !== TS_DISARMED) fail("not DISARMED after STOP with a pulse");
      end
    endcase
  end
  foreach (ts_same_cycle[i])
    if (ts_same_cycle[i] != 1)
      fail($sformatf("same-cycle case %0d met %0d times, once expected", i, ts_same_cycle[i]));
  if (ts_loads != ts_accepts) fail("an accepted pulse without a load");
endtask

// Falling-edge pulses with a filter of 3 (time-sync page, section 4): a
// low glitch of two cycles is ignored, a low pulse of four loads; a level
// held active through ARM is no pulse until it goes inactive and active
// again.
task automatic scn_tsync_falling();
  logic [31:0] rdata;
  ts_start();
  sync_pin = 1'b1;
  wait_cycles(4);
  ts_write(TS_CONFIG, 32'h2);
  ts_write(TS_FILTER, 32'd3);
  ts_write(TS_PRESET, 32'h0000_0031);
  ts_write(TS_CMD, 32'h1);
  // A low glitch shorter than the filter, then a low pulse.
  @(negedge clk);
  sync_pin = 1'b0;
  wait_cycles(2);
  sync_pin = 1'b1;
  wait_cycles(20);
  if (ts_accepts != 0) fail("a glitch shorter than the filter was accepted");
  @(negedge clk);
  sync_pin = 1'b0;
  wait_cycles(4);
  sync_pin = 1'b1;
  wait_cycles(20);
  if (ts_accepts != 1 || ts_loads != 1) fail("a falling pulse of four cycles did not load");
  // Low before the ARM and held: detected while DISARMED, ignored, and no
  // detection at the ARM.
  @(negedge clk);
  sync_pin = 1'b0;
  wait_cycles(10);
  ts_write(TS_PRESET, 32'h0000_0032);
  ts_write(TS_CMD, 32'h1);
  wait_cycles(30);
  if (ts_accepts != 1) fail("a level held active through ARM was taken as a pulse");
  sync_pin = 1'b1;
  wait_cycles(3);
  sync_pin = 1'b0;
  wait_cycles(10);
  sync_pin = 1'b1;
  wait_cycles(10);
  if (ts_accepts != 2) fail("the pulse after the held level was not accepted");
  apb_read_expect(TS_BASE + 16'(TS_STATUS), "STATUS", rdata);
  ts_read_all();
endtask

task automatic run_tsync(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO tsync_track");
    $display("SCENARIO tsync_jumps");
    $display("SCENARIO tsync_load_lost");
    $display("SCENARIO tsync_desync");
    $display("SCENARIO tsync_same_cycle");
    $display("SCENARIO tsync_falling");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "tsync_track": scn_tsync_track();
    "tsync_jumps": scn_tsync_jumps();
    "tsync_load_lost": scn_tsync_load_lost();
    "tsync_desync": scn_tsync_desync();
    "tsync_same_cycle": scn_tsync_same_cycle();
    "tsync_falling": scn_tsync_falling();
    default: found = 1'b0;
  endcase
endtask
