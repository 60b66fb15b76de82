// JTAG adapter model for the benches: runs a queued TMS/TDI sequence one TCK
// period per entry, asynchronous to clk, inside the JTAG page's timing
// requirements (section "Figures"), samples TDO at each TCK rise, pulses
// TRST_N on request.
module tb_jtag_driver #(
    parameter longint CLK_PS = 20346,
    // time of the first rising clock edge
    parameter longint FIRST_EDGE_PS = 10173
) (
    input  logic clk,
    input  logic tdo,
    output logic tck,
    output logic tms,
    output logic tdi,
    output logic trst_n
);
  import elver_jtag_tap_ref_pkg::*;

  // Pin changes keep this far from a rising clock edge, so that the
  // synchronizers see each change on a predictable edge.
  localparam longint EDGE_MARGIN_PS = 1500;
  localparam longint STEP_PS = 700;

  // Timing modes: every figure at its minimum, random extras, slow.
  localparam int MODE_MIN = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_SLOW = 2;
  // Minimum figures, and TMS/TDI change at the end of their hold time, two
  // cycles after the rise, rather than in the low phase.
  localparam int MODE_MIN_HOLD = 3;


  int                mode;
  // The sequence to run: one entry per TCK period; TDO sampled at each rise.
  logic              seq_tms         [$];
  logic              seq_tdi         [$];
  logic              seq_tdo         [$];
  // Entry before whose TCK period TRST_N is pulsed (-1: none), and whether
  // TCK toggles while TRST_N is low.
  int                trst_before;
  logic              trst_toggle;
  // Times and core cycle of the last TCK rise, TCK fall and TRST_N rise.
  longint            last_rise_ps;
  longint            last_fall_ps;
  longint            trst_rise_ps;
  int unsigned       last_rise_cycle;
  int unsigned       rises;
  int unsigned       cycle;
  // Set by a bench that wants the rise of entry align_index in core cycle
  // align_cycle, align_offset_ps after its rising clock edge (-1: none).
  int                align_index;
  int unsigned       align_cycle;
  longint            align_offset_ps;
  logic              align_missed;
  // Core cycle of each entry's TCK rise, of the last sequence run.
  int unsigned       seq_rise_cycle  [$];
  // The adapter's own walk of the TAP states, to build scans, and the
  // entries whose rise is in Shift-xR (TDO sampled there is a shifted-out
  // bit).
  logic        [3:0] walk;
  int unsigned       shift_index     [$];

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b1;
    trst_n = 1'b1;
    mode = MODE_RANDOM;
    trst_before = -1;
    trst_toggle = 1'b0;
    last_rise_ps = 0;
    last_fall_ps = 0;
    trst_rise_ps = 0;
    last_rise_cycle = 0;
    rises = 0;
    align_index = -1;
    align_cycle = 0;
    align_offset_ps = 0;
    align_missed = 1'b0;
    walk = ST_RESET;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  function automatic longint extra(input longint most_ps);
    if (most_ps <= 0) return 0;
    return longint'($urandom_range(32'(most_ps)));
  endfunction

  function automatic longint extra_for_mode(input int cycles_random, input int cycles_slow);
    case (mode)
      MODE_MIN, MODE_MIN_HOLD: return 0;
      MODE_SLOW: return extra(longint'(cycles_slow) * CLK_PS);
      default: return extra(longint'(cycles_random) * CLK_PS);
    endcase
  endfunction

  // Waits at least wait_ps, then on until the time is clear of a clock edge.
  task automatic wait_clear(input longint wait_ps);
    longint phase;
    if (wait_ps > 0) #(wait_ps);
    forever begin
      phase = ($time - FIRST_EDGE_PS) % CLK_PS;
      if (phase < 0) phase = phase + CLK_PS;
      if (phase >= EDGE_MARGIN_PS && phase <= CLK_PS - EDGE_MARGIN_PS) break;
      #(STEP_PS);
    end
  endtask

  // Waits until the absolute time at_ps, then off any clock edge.
  task automatic wait_until(input longint at_ps);
    wait_clear(at_ps - $time);
  endtask

  function automatic longint max3(input longint a, input longint b, input longint c);
    longint m;
    m = a > b ? a : b;
    return m > c ? m : c;
  endfunction

  // One TCK period: TMS and TDI change in the low phase (hold after the last
  // rise, setup before this one), TDO is sampled just before the rise.
  task automatic clock_bit(input logic tms_value, input logic tdi_value, input logic aligned,
                           input logic has_next, input logic tms_next, input logic tdi_next,
                           output logic tdo_value);
    longint rise_at;
    // TCK is low; the last rise is at least the high time of four cycles
    // back, so the hold of two cycles is met.
    if (mode == MODE_MIN || mode == MODE_MIN_HOLD) wait_until(last_fall_ps + 3 * CLK_PS);
    else wait_clear(extra_for_mode(2, 12));
    tms = tms_value;
    tdi = tdi_value;
    rise_at = max3(
        $time + CLK_PS + extra_for_mode(
            2, 8
        ),
        last_fall_ps + 4 * CLK_PS + extra_for_mode(
            2, 8
        ),
        trst_rise_ps + 2 * CLK_PS + extra_for_mode(
            1, 4)
    );
    wait_until(rise_at);
    if (aligned) begin
      if (cycle >= align_cycle) align_missed = 1'b1;
      wait (cycle >= align_cycle);
      #(align_offset_ps);
    end
    tdo_value = tdo;
    tck = 1'b1;
    last_rise_ps = $time;
    last_rise_cycle = cycle;
    rises = rises + 1;
    if (mode == MODE_MIN_HOLD && has_next) begin
      wait_clear(2 * CLK_PS);
      tms = tms_next;
      tdi = tdi_next;
      wait_until(last_rise_ps + 4 * CLK_PS);
    end else begin
      wait_clear(4 * CLK_PS + extra_for_mode(3, 20));
    end
    tck = 1'b0;
    last_fall_ps = $time;
  endtask

  // TRST_N low for at least two cycles; optionally TCK toggles meanwhile,
  // which the TAP must ignore. TCK is low when it returns.
  task automatic pulse_trst();
    wait_clear(CLK_PS + extra_for_mode(2, 6));
    trst_n = 1'b0;
    if (trst_toggle) begin
      wait_clear(CLK_PS + extra(CLK_PS));
      tms = 1'($urandom_range(1));
      tck = 1'b1;
      wait_clear(4 * CLK_PS + extra(2 * CLK_PS));
      tck = 1'b0;
      last_fall_ps = $time;
      wait_clear(CLK_PS + extra(CLK_PS));
    end else begin
      wait_clear(2 * CLK_PS + extra_for_mode(3, 10));
    end
    trst_n = 1'b1;
    trst_rise_ps = $time;
  endtask

  task automatic run_seq();
    logic sampled;
    seq_tdo.delete();
    seq_rise_cycle.delete();
    foreach (seq_tms[i]) begin
      if (trst_before == i) pulse_trst();
      if (i + 1 < seq_tms.size() && trst_before != i + 1)
        clock_bit(seq_tms[i], seq_tdi[i], align_index == i, 1'b1, seq_tms[i+1], seq_tdi[i+1],
                  sampled);
      else clock_bit(seq_tms[i], seq_tdi[i], align_index == i, 1'b0, 1'b0, 1'b0, sampled);
      seq_tdo.push_back(sampled);
      seq_rise_cycle.push_back(last_rise_cycle);
    end
    if (trst_before >= seq_tms.size()) pulse_trst();
    trst_before = -1;
    align_index = -1;
    seq_tms.delete();
    seq_tdi.delete();
  endtask

  task automatic add(input logic tms_value, input logic tdi_value);
    seq_tms.push_back(tms_value);
    seq_tdi.push_back(tdi_value);
  endtask

  // --------------------------------------------------- scan building
  task automatic begin_seq();
    shift_index.delete();
  endtask

  task automatic step(input logic tms_value, input logic tdi_value);
    if (walk == ST_SHIFT_DR || walk == ST_SHIFT_IR) shift_index.push_back(seq_tms.size());
    add(tms_value, tdi_value);
    walk = tap_successor(walk, tms_value);
  endtask

  // Five TMS-high rises from any state, then Run-Test/Idle.
  task automatic to_idle();
    if (walk != ST_RUN_IDLE) begin
      repeat (5) step(1'b1, 1'($urandom));
      step(1'b0, 1'($urandom));
    end
  endtask

  task automatic ir_scan(input logic [3:0] code);
    to_idle();
    step(1'b1, 1'b0);  // Select-DR
    step(1'b1, 1'b0);  // Select-IR
    step(1'b0, 1'b0);  // Capture-IR
    step(1'b0, 1'b0);  // Shift-IR
    for (int i = 0; i < 4; i++) step(i == 3, code[i]);
    step(1'b1, 1'b0);  // Update-IR
    step(1'b0, 1'b0);  // Run-Test/Idle
  endtask

  // A DR scan of the given bits from Run-Test/Idle. pause_mask[i] pauses
  // after bit i (Exit1-DR, Pause-DR, Exit2-DR, back to Shift-DR); end_by_exit2
  // leaves through Pause-DR and Exit2-DR instead of Exit1-DR. Returns the
  // entry of the rise in Capture-DR.
  task automatic dr_scan(input logic bits[$], input logic pause_mask[$], input logic end_by_exit2,
                         output int capture_index);
    to_idle();
    step(1'b1, 1'b0);  // Select-DR
    step(1'b0, 1'b0);  // Capture-DR
    capture_index = seq_tms.size();
    if (bits.size() == 0) begin
      step(1'b1, 1'b0);  // Exit1-DR
    end else begin
      step(1'b0, 1'b0);  // Shift-DR
      foreach (bits[i]) begin
        if (i == bits.size() - 1) begin
          step(1'b1, bits[i]);
        end else if (pause_mask.size() > i && pause_mask[i]) begin
          step(1'b1, bits[i]);  // Exit1-DR
          step(1'b0, 1'($urandom));  // Pause-DR
          repeat ($urandom_range(2)) step(1'b0, 1'($urandom));
          step(1'b1, 1'($urandom));  // Exit2-DR
          step(1'b0, 1'($urandom));  // Shift-DR
        end else begin
          step(1'b0, bits[i]);
        end
      end
    end
    if (end_by_exit2) begin
      step(1'b0, 1'($urandom));  // Pause-DR
      repeat ($urandom_range(2)) step(1'b0, 1'($urandom));
      step(1'b1, 1'($urandom));  // Exit2-DR
    end
    step(1'b1, 1'b0);  // Update-DR
    step(1'b0, 1'b0);  // Run-Test/Idle
  endtask

  // Bits shifted out, in order, of the last sequence run.
  task automatic shifted_out(output logic bits[$]);
    bits.delete();
    foreach (shift_index[i]) bits.push_back(seq_tdo[shift_index[i]]);
  endtask

endmodule
