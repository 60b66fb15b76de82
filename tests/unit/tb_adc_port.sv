// Unit bench for elver_adc_port: every output is compared each cycle with a
// reference written from the elver-seq specification, "Instruction timing"
// (SEL, SAMPLE) and "ADC port", under exec-like requests and random stops.
module tb_adc_port_env
  import elver_pkg::*;
#(
    parameter int unsigned CONV = 16,
    parameter int unsigned SEED = 1,
    parameter int unsigned RUN_CYCLES = 150000
) (
    input  logic clk,
    output logic done
);

  elver_adc_if adc_bus ();
  logic                rst_n;
  logic [SAMPLE_W-1:0] adc_data;
  logic [  NUM_CH-1:0] oeb_ch;
  logic                oeb_hk;
  logic [         1:0] hk_sel;
  logic                smpclk;

  elver_adc_port #(
      .CONV_CYCLES_P(CONV)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .adc          (adc_bus.port),
      .adc_data_i   (adc_data),
      .adc_oeb_ch_no(oeb_ch),
      .adc_oeb_hk_no(oeb_hk),
      .adc_hk_sel_o (hk_sel),
      .adc_smpclk_o (smpclk)
  );

  // ------------------------------------------------------------ reference
  // ref_enabled is the source whose OE is low (SRC_NONE: all high);
  // ref_pending is the source whose OE falls on the next edge.
  logic [SRC_W-1:0] ref_cur;
  logic [SRC_W-1:0] ref_enabled;
  logic [SRC_W-1:0] ref_pending;
  logic [1:0] ref_hk_sel;
  logic ref_smpclk;
  logic ref_converting;
  int unsigned ref_phase;
  logic ref_valid;
  logic [SAMPLE_W-1:0] ref_data;
  logic ref_data_known;

  function automatic logic is_hk(logic [SRC_W-1:0] src);
    return src[3:2] == 2'b10;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_cur <= SRC_NONE;
      ref_enabled <= SRC_NONE;
      ref_pending <= SRC_NONE;
      ref_hk_sel <= 2'd0;
      ref_smpclk <= 1'b0;
      ref_converting <= 1'b0;
      ref_phase <= 0;
      ref_valid <= 1'b0;
      ref_data_known <= 1'b0;
    end else if (adc_bus.safe) begin
      // Safe state: HK_SEL keeps its value, the capture register holds.
      ref_cur <= SRC_NONE;
      ref_enabled <= SRC_NONE;
      ref_pending <= SRC_NONE;
      ref_smpclk <= 1'b0;
      ref_converting <= 1'b0;
      ref_valid <= 1'b0;
    end else begin
      ref_valid <= 1'b0;
      if (ref_converting) begin
        ref_phase <= ref_phase + 1;
        if (ref_phase + 1 == CONV / 2) ref_smpclk <= 1'b0;
        if (ref_phase + 1 == CONV) begin
          ref_data <= adc_data;
          ref_data_known <= 1'b1;
          ref_valid <= 1'b1;
          ref_converting <= 1'b0;
        end
      end
      if (adc_bus.sample_req) begin
        ref_converting <= 1'b1;
        ref_phase <= 0;
        ref_smpclk <= 1'b1;
      end
      if (adc_bus.sel_req && adc_bus.sel_src != ref_cur) begin
        // Break before make; this also overrides an enable still pending.
        ref_cur <= adc_bus.sel_src;
        ref_enabled <= SRC_NONE;
        ref_pending <= adc_bus.sel_src;
        if (is_hk(adc_bus.sel_src)) ref_hk_sel <= adc_bus.sel_src[1:0];
      end else if (ref_pending != SRC_NONE) begin
        ref_enabled <= ref_pending;
        ref_pending <= SRC_NONE;
      end
    end
  end

  // -------------------------------------------------------------- checks
  int unsigned cycle;
  int unsigned checked_cycles;
  int unsigned captures;
  int unsigned cancelled_captures;
  int unsigned source_changes;
  int unsigned same_source_sels;
  int unsigned overridden_enables;
  int unsigned hk_to_hk;
  int unsigned resets_in_operation;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  task automatic check(input string signal_name, input logic [31:0] got,
                       input logic [31:0] expected);
    if (got !== expected) begin
      $display("FAIL tb_adc_port: cycle %0d (CONV_CYCLES %0d) %s expected 0x%0h got 0x%0h", cycle,
               CONV, signal_name, expected, got);
      $fatal(1, "tb_adc_port mismatch");
    end
  endtask

  task automatic check_outputs();
    logic [NUM_CH-1:0] expected_oeb_ch;
    logic expected_oeb_hk;
    expected_oeb_ch = '1;
    if (ref_enabled < SRC_W'(NUM_CH)) expected_oeb_ch[ref_enabled[2:0]] = 1'b0;
    expected_oeb_hk = !is_hk(ref_enabled);
    if ($countones({~oeb_ch, ~oeb_hk}) > 1) begin
      $display("FAIL tb_adc_port: cycle %0d (CONV_CYCLES %0d) two OEs low: OEB_CH 0x%0h OEB_HK %0b",
               cycle, CONV, oeb_ch, oeb_hk);
      $fatal(1, "tb_adc_port mismatch");
    end
    check("adc_oeb_ch_no", 32'(oeb_ch), 32'(expected_oeb_ch));
    check("adc_oeb_hk_no", 32'(oeb_hk), 32'(expected_oeb_hk));
    check("adc_hk_sel_o", 32'(hk_sel), 32'(ref_hk_sel));
    check("adc_smpclk_o", 32'(smpclk), 32'(ref_smpclk));
    check("cur_src", 32'(adc_bus.cur_src), 32'(ref_cur));
    check("sample_valid", 32'(adc_bus.sample_valid), 32'(ref_valid));
    // The capture register is loaded only on the capture edge, so it holds
    // the last capture in every later cycle.
    if (ref_data_known) check("sample_data", 32'(adc_bus.sample_data), 32'(ref_data));
    checked_cycles++;
  endtask

  // ------------------------------------------------- exec-like stimulus
  // next_issue is the issue edge of the next instruction; its request is
  // driven in cycle next_issue - 1.
  int unsigned next_issue;
  int unsigned abort_at;
  int unsigned idle_left;
  int unsigned reset_left;
  logic running;
  logic hold_safe_idle;

  function automatic logic [SRC_W-1:0] pick_source();
    int unsigned choice = $urandom % 16;
    if (ref_cur != SRC_NONE && choice < 5) return ref_cur;
    if (is_hk(ref_cur) && choice < 8) return SRC_HK0 + SRC_W'($urandom % 4);
    if (choice == 8) return SRC_NONE;
    return SRC_W'($urandom % 12);
  endfunction

  task automatic stop_now();
    adc_bus.safe = 1'b1;
    running = 1'b0;
    idle_left = 1 + $urandom % 6;
    hold_safe_idle = ($urandom % 3) == 0;
  endtask

  task automatic issue_next();
    int unsigned choice = $urandom % 20;
    logic [SRC_W-1:0] src;
    if (choice < 8) begin
      src = pick_source();
      adc_bus.sel_req = 1'b1;
      adc_bus.sel_src = src;
      if (src == ref_cur) same_source_sels++;
      else begin
        source_changes++;
        if (ref_pending != SRC_NONE) overridden_enables++;
        if (is_hk(src) && is_hk(ref_cur)) hk_to_hk++;
      end
      // A stop requested in the SEL's own cycle overrides its pending enable.
      if ($urandom % 8 == 0) abort_at = next_issue;
      next_issue = next_issue + 1;
    end else if (choice < 15 && ref_cur != SRC_NONE) begin
      adc_bus.sample_req = 1'b1;
      // Stops around the capture edge: before, on and after it.
      if ($urandom % 4 == 0) abort_at = next_issue + CONV - 2 + $urandom % 3;
      next_issue = next_issue + CONV + 1;
    end else if (choice == 15) begin
      // HALT: the pins go safe on its issue edge.
      stop_now();
    end else begin
      next_issue = next_issue + 1 + $urandom % 4;
    end
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    rst_n = 1'b0;
    adc_bus.sel_req = 1'b0;
    adc_bus.sel_src = SRC_NONE;
    adc_bus.sample_req = 1'b0;
    adc_bus.safe = 1'b0;
    adc_data = '0;
    running = 1'b0;
    hold_safe_idle = 1'b0;
    idle_left = 3;
    reset_left = 0;
    abort_at = 0;
    checked_cycles = 0;
    captures = 0;
    cancelled_captures = 0;
    source_changes = 0;
    same_source_sels = 0;
    overridden_enables = 0;
    hk_to_hk = 0;
    resets_in_operation = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (cycle < RUN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      if (ref_valid) captures++;
      // A fresh bus value every cycle shows a capture one edge off.
      adc_data = SAMPLE_W'($urandom);
      adc_bus.sel_req = 1'b0;
      adc_bus.sel_src = SRC_W'($urandom);
      adc_bus.sample_req = 1'b0;
      adc_bus.safe = 1'b0;
      if (reset_left > 0) begin
        reset_left--;
        rst_n = reset_left == 0;
      end else if ($urandom % 20000 == 0) begin
        rst_n = 1'b0;
        reset_left = 1 + $urandom % 3;
        running = 1'b0;
        idle_left = 2;
        resets_in_operation++;
      end else if (running) begin
        if (abort_at == cycle || $urandom % 300 == 0) begin
          if (ref_converting) cancelled_captures++;
          stop_now();
        end else if (cycle + 1 == next_issue) begin
          issue_next();
        end
      end else begin
        adc_bus.safe = hold_safe_idle;
        idle_left--;
        if (idle_left == 0) begin
          running = 1'b1;
          adc_bus.safe = 1'b0;
          next_issue = cycle + 2;
        end
      end
    end
    $display("tb_adc_port CONV_CYCLES %0d: %0d cycles checked, %0d captures, %0d cut by a stop,",
             CONV, checked_cycles, captures, cancelled_captures);
    $display(
        "  %0d source changes, %0d same-source SELs, %0d overridden enables, %0d HK to HK, %0d resets",
        source_changes, same_source_sels, overridden_enables, hk_to_hk, resets_in_operation);
    if (captures == 0 || overridden_enables == 0 || hk_to_hk == 0 || same_source_sels == 0) begin
      $display("FAIL tb_adc_port: a required case was never exercised");
      $fatal(1, "tb_adc_port coverage");
    end
    done = 1'b1;
  end

endmodule

module tb_adc_port;
  logic clk;
  logic done_default;
  logic done_short;

  tb_unit_shell #(
      .NAME("tb_adc_port"),
      .WATCHDOG_CYCLES(400000)
  ) u_shell (
      .clk(clk),
      .done_a(done_default),
      .done_b(done_short)
  );

  tb_adc_port_env #(
      .CONV(16),
      .SEED(11)
  ) env_default (
      .clk (clk),
      .done(done_default)
  );

  // The shortest legal conversion time reaches every edge case more often.
  tb_adc_port_env #(
      .CONV(4),
      .SEED(12)
  ) env_short (
      .clk (clk),
      .done(done_short)
  );

endmodule
