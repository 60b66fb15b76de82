// Top-level checker for elver-seq: pin safety, run control, instruction
// stream, capture FIFO and command port handshakes, from the specification.
// Bound into elver_top; reads only the flat pins and the interface signals.
module elver_top_chk
  import elver_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    // front-end and status pins
    input logic   [             NUM_CH-1:0] adc_oeb_ch_no,
    input logic                             adc_oeb_hk_no,
    input logic                             adc_smpclk_o,
    input logic                             dac_sdo_o,
    input logic                             dac_sck_o,
    input logic                             dac_sync_no,
    input logic                             dac_cal_en_o,
    input logic                             running_o,
    input logic                             error_o,
    input logic                             fail_o,
    input logic                             cap_avail_o,
    // run control
    input logic                             ctrl_run,
    input logic                             ctrl_abort,
    input logic                             ctrl_clear_flags,
    input logic                             ctrl_run_ok,
    input state_e                           ctrl_state,
    input logic                             ctrl_fail_flag,
    input logic                             ctrl_late_flag,
    input logic                             ctrl_trig_timeout_flag,
    // instruction stream
    input logic                             instr_valid,
    input op_e                              instr_op,
    input logic                             instr_issue,
    input logic                             instr_flush,
    // capture push
    input logic                             push_valid,
    input logic                             push_pair_first,
    input logic                             push_pair_second,
    // capture read side
    input logic                             capr_head_valid,
    input logic                             capr_take,
    input logic                             capr_commit,
    input logic                             capr_rewind,
    input logic                             capr_flush,
    input logic                             capr_clear_flags,
    input logic   [$clog2(CAP_DEPTH)+1-1:0] capr_level,
    input logic                             capr_overflow,
    // command port
    input logic                             cmd_frame_start,
    input logic                             cmd_tx_load,
    input logic                             cmd_rx_valid,
    input logic                             cmd_frame_end,
    input logic                             cmd_frame_error,
    // ADC port requests and current source
    input logic                             adc_sel_req,
    input logic   [              SRC_W-1:0] adc_sel_src,
    input logic                             adc_sample_req,
    input logic                             adc_safe,
    input logic   [              SRC_W-1:0] adc_cur_src,
    input logic   [                    1:0] adc_hk_sel_o,
    // DAC serializer requests
    input logic                             dac_start,
    input logic                             dac_busy
);

  localparam int unsigned OE_COUNT = NUM_CH + 1;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;

  // All nine active-low output enables, HK in the top bit.
  logic [OE_COUNT-1:0] oe_n;
  assign oe_n = {adc_oeb_hk_no, adc_oeb_ch_no};

  // Safe state of the specification's section 7 at the pins.
  logic safe_pins;
  assign safe_pins = (&oe_n) && !adc_smpclk_o && dac_sync_no && !dac_sck_o && !dac_sdo_o
      && !dac_cal_en_o;

  logic is_running;
  assign is_running = (ctrl_state == ST_RUNNING);

  logic abort_running;
  assign abort_running = ctrl_abort && is_running;

  // Records taken from the FIFO and not yet committed. A rewind returns the
  // read pointer to the oldest uncommitted record; a flush (CLEAR_FIFO or a
  // memory test cycle) removes every taken record, and a take in the flush
  // cycle holds nothing (specification, sections 8, 12 and 17). The FIFO
  // ignores a commit with nothing taken (a_commit_taken reports it), so the
  // count does not go below zero either.
  logic [LEVEL_W-1:0] taken_count_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_count_q <= '0;
    end else if (capr_rewind || capr_flush) begin
      taken_count_q <= '0;
    end else begin
      taken_count_q <= taken_count_q + LEVEL_W'(capr_take)
          - LEVEL_W'(capr_commit && (taken_count_q != '0));
    end
  end

  // Command port frame tracking: a frame runs from frame_start to the cycle
  // of its frame_end or frame_error, inclusive.
  logic in_frame_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
    end else if (cmd_frame_end || cmd_frame_error) begin
      in_frame_q <= 1'b0;
    end else if (cmd_frame_start) begin
      in_frame_q <= 1'b1;
    end
  end

  // One cycle of pin history; reset leaves every OE high.
  logic [OE_COUNT-1:0] oe_n_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      oe_n_q <= '1;
    end else begin
      oe_n_q <= oe_n;
    end
  end

  // The enables that the current source allows low; none for SRC_NONE.
  logic              cur_is_ch;
  logic              cur_is_hk;
  logic [NUM_CH-1:0] cur_ch_onehot;
  assign cur_is_ch = adc_cur_src < SRC_HK0;
  assign cur_is_hk = (adc_cur_src >= SRC_HK0) && (adc_cur_src < SRC_HK0 + SRC_W'(4));
  assign cur_ch_onehot = cur_is_ch ? (NUM_CH'(1) << adc_cur_src[SRC_W-2:0]) : '0;

  // A SEL to a housekeeping source that takes effect on the next edge.
  logic sel_hk_req;
  assign sel_hk_req = adc_sel_req && !adc_safe && (adc_sel_src >= SRC_HK0)
      && (adc_sel_src < SRC_HK0 + SRC_W'(4));

  // Sticky flags may fall on the edge after these events only.
  logic core_flag_clear;
  assign core_flag_clear = ctrl_clear_flags || ctrl_run || !rst_ni;
  logic fifo_flag_clear;
  assign fifo_flag_clear = capr_clear_flags || !rst_ni;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ------------------------------------------------------------ pins

  a_single_oe :
  assert property ($onehot0(~oe_n))
  else $error("more than one ADC output enable low: %b", oe_n);

  // An OE may fall only when every OE was high in the previous cycle.
  a_break_before_make :
  assert property ((|(oe_n_q & ~oe_n)) |-> (&oe_n_q))
  else $error("OE fell while another OE was low: %b then %b", oe_n_q, oe_n);

  // The pins leave the safe state only through SEL: a low channel enable is
  // the current source's, and the HK enable only with an HK source whose
  // index HK_SEL holds.
  a_oe_ch_is_source :
  assert property ((~adc_oeb_ch_no & ~cur_ch_onehot) == '0)
  else $error("channel enable low that is not the current source %0d", adc_cur_src);

  a_oe_hk_is_source :
  assert property (!adc_oeb_hk_no |-> (cur_is_hk && (adc_hk_sel_o == adc_cur_src[1:0])))
  else $error("HK enable low without the matching HK source");

  a_hk_sel_only_on_sel :
  assert property ($changed(adc_hk_sel_o) |-> $past(sel_hk_req || !rst_ni))
  else $error("HK_SEL changed without a SEL to a housekeeping source");

  // The sample clock rises on SAMPLE's issue edge and only there.
  a_smpclk_on_sample :
  assert property ((adc_sample_req && !adc_safe) |=> adc_smpclk_o)
  else $error("sample clock not high on the edge after the sample request");

  a_smpclk_rise_needs_sample :
  assert property ($rose(adc_smpclk_o) |-> $past(adc_sample_req))
  else $error("sample clock rose without a sample request");

  a_safe_after_reset :
  assert property (disable iff (1'b0) !rst_ni |=> safe_pins)
  else $error("pins not in the safe state on the edge after reset sampled low");

  a_safe_after_abort :
  assert property (abort_running |=> safe_pins)
  else $error("pins not in the safe state on the edge after ABORT while running");

  a_abort_state :
  assert property (abort_running |=> (ctrl_state == ST_ABORTED))
  else $error("state is not ABORTED on the edge after ABORT while running");

  // Every stop (HALT, error, ABORT) reaches the safe state on its stop edge,
  // and the pins leave it only by an instruction, so it holds while stopped.
  a_safe_when_stopped :
  assert property (!is_running |-> safe_pins)
  else $error("pins not in the safe state while the sequencer is stopped");

  a_running_pin :
  assert property (running_o == is_running)
  else $error("running_o differs from state == RUNNING");

  a_error_pin :
  assert property (error_o == (ctrl_state == ST_ERROR))
  else $error("error_o differs from state == ERROR");

  a_fail_pin :
  assert property (fail_o == ctrl_fail_flag)
  else $error("fail_o differs from the sticky FAIL flag");

  a_cap_avail_pin :
  assert property (cap_avail_o == (capr_level != '0))
  else $error("cap_avail_o differs from FIFO level != 0");

  // ------------------------------------------------------ run control

  a_run_only_when_ok :
  assert property (ctrl_run |-> ctrl_run_ok)
  else $error("RUN passed to the core while run_ok is low");

  a_run_ok_not_running :
  assert property (ctrl_run_ok |-> !is_running)
  else $error("run_ok high while RUNNING");

  // Instruction 0 issues on the edge after RUN, or its error halts there.
  a_run_starts :
  assert property (ctrl_run |-> (instr_issue || instr_flush))
  else $error("RUN accepted but instruction 0 neither issues nor halts");

  a_abort_no_issue :
  assert property (abort_running |-> !instr_issue)
  else $error("instruction issued in the ABORT cycle");

  a_abort_flush :
  assert property (abort_running |-> instr_flush)
  else $error("ABORT while running without a flush");

  // ------------------------------------------------ instruction stream

  a_issue_valid :
  assert property (instr_issue |-> instr_valid)
  else $error("issue without a valid D word");

  a_issue_when_running :
  assert property (instr_issue |-> (is_running || ctrl_run))
  else $error("issue while not running and not starting");

  a_no_fetch_bubble :
  assert property ((instr_issue && (instr_op != OP_HALT)) |=> instr_valid)
  else $error("fetch bubble: D not valid in the cycle after an issue");

  a_no_issue_on_flush :
  assert property (!(instr_issue && instr_flush))
  else $error("issue and flush in the same cycle");

  a_flush_stops :
  assert property ((instr_flush && is_running) |=> !is_running)
  else $error("flush while running did not stop the sequencer");

  // ---------------------------------------------------- sticky flags

  a_fail_sticky :
  assert property ($fell(ctrl_fail_flag) |-> $past(core_flag_clear))
  else $error("FAIL fell without CLEAR_FLAGS or RUN");

  a_late_sticky :
  assert property ($fell(ctrl_late_flag) |-> $past(core_flag_clear))
  else $error("LATE fell without CLEAR_FLAGS or RUN");

  a_trig_timeout_sticky :
  assert property ($fell(ctrl_trig_timeout_flag) |-> $past(core_flag_clear))
  else $error("TRIG_TIMEOUT fell without CLEAR_FLAGS or RUN");

  // RUN keeps the FIFO and its flags: OVERFLOW falls only on CLEAR_FLAGS.
  a_overflow_sticky :
  assert property ($fell(capr_overflow) |-> $past(fifo_flag_clear))
  else $error("OVERFLOW fell without CLEAR_FLAGS");

  // ---------------------------------------------------- capture push

  a_pair_first_push :
  assert property (push_pair_first |-> push_valid)
  else $error("pair_first without push");

  a_pair_second_push :
  assert property (push_pair_second |-> push_valid)
  else $error("pair_second without push");

  a_pair_exclusive :
  assert property (!(push_pair_first && push_pair_second))
  else $error("pair_first and pair_second in the same cycle");

  a_pair_second_after_first :
  assert property (push_pair_second |-> $past(push_pair_first))
  else $error("pair_second not right after pair_first");

  // A TSTAMP pair stays atomic, even when ABORT follows its coarse record.
  a_pair_first_then_second :
  assert property (push_pair_first |=> push_pair_second)
  else $error("pair_first not followed by pair_second");

  a_push_when_running :
  assert property (push_valid |-> (is_running || push_pair_second))
  else $error("record pushed while the sequencer is stopped");

  // ------------------------------------------------- capture read side

  a_fifo_level_range :
  assert property (capr_level <= LEVEL_W'(CAP_DEPTH))
  else $error("FIFO level %0d above CAP_DEPTH", capr_level);

  a_take_head_valid :
  assert property (capr_take |-> capr_head_valid)
  else $error("take while the FIFO head is not valid");

  a_take_within_level :
  assert property (capr_take |-> (taken_count_q < capr_level))
  else $error("take beyond the committed occupancy");

  a_commit_taken :
  assert property (capr_commit |-> (taken_count_q != '0))
  else $error("commit without an outstanding take");

  // --------------------------------------------------- command port

  a_cmd_rx_pulse :
  assert property (cmd_rx_valid |=> !cmd_rx_valid)
  else $error("rx_valid longer than one cycle");

  a_cmd_end_exclusive :
  assert property (!(cmd_frame_end && cmd_frame_error))
  else $error("frame_end and frame_error in the same cycle");

  a_cmd_start_loads :
  assert property (cmd_frame_start |-> cmd_tx_load)
  else $error("frame_start without the first tx_load");

  a_cmd_start_outside :
  assert property (cmd_frame_start |-> !in_frame_q)
  else $error("frame_start inside a frame");

  a_cmd_tx_load_in_frame :
  assert property (cmd_tx_load |-> (in_frame_q || cmd_frame_start))
  else $error("tx_load outside a frame");

  a_cmd_rx_in_frame :
  assert property (cmd_rx_valid |-> in_frame_q)
  else $error("rx_valid outside a frame");

  a_cmd_end_in_frame :
  assert property ((cmd_frame_end || cmd_frame_error) |-> in_frame_q)
  else $error("frame_end or frame_error outside a frame");

  // ------------------------------------------------------------ DAC

  a_dac_start_idle :
  assert property (dac_start |-> !dac_busy)
  else $error("DAC frame started while the serializer is busy");

  // SYNC falls on DACW's issue edge.
  a_dac_sync_falls :
  assert property ((dac_start && !ctrl_abort) |=> !dac_sync_no)
  else $error("SYNC did not fall on the edge after the DAC start request");

  a_dac_sync_fall_needs_start :
  assert property ($fell(dac_sync_no) |-> $past(dac_start))
  else $error("SYNC fell without a DAC start request");

  // SCK pulses only inside a SYNC frame.
  a_dac_sck_in_frame :
  assert property (dac_sck_o |-> !dac_sync_no)
  else $error("DAC SCK high while SYNC is high");

  // ---------------------------------------------------------- covers

  c_fifo_full :
  cover property (capr_level == LEVEL_W'(CAP_DEPTH));

  c_fifo_overflow :
  cover property ($rose(capr_overflow));

  c_push_commit_full :
  cover property (push_valid && capr_commit && (capr_level == LEVEL_W'(CAP_DEPTH)));

  c_rewind_taken :
  cover property (capr_rewind && (taken_count_q != '0));

  c_flush_taken :
  cover property (capr_flush && (taken_count_q != '0));

  c_abort_mid_dac :
  cover property (abort_running && !dac_sync_no);

  c_abort_mid_pair :
  cover property (abort_running && push_pair_first);

  c_error_halt :
  cover property ($rose(error_o));

  // A source change: one OE low, all high for the break edge, another low.
  c_source_switch :
  cover property ((oe_n != '1) ##1 (&oe_n) ##1 ((oe_n != '1) && (oe_n != $past(oe_n, 2))));

  c_framing_error :
  cover property (cmd_frame_error);

endmodule
