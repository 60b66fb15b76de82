// Checker of the JTAG front end, from the JTAG page: TAP state successors on
// each detected TCK rise, the TDO enable rule, and the command-port
// handshake of CMD frames. Bound into elver_jtag_tap; it detects the TCK
// edges from the pins with its own synchronizer model.
module elver_jtag_chk (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       jtag_tck_i,
    input logic       jtag_tms_i,
    input logic       jtag_trst_ni,
    input logic       jtag_tdo_o,
    input logic       jtag_tdo_oe_o,
    input logic [3:0] tap_state,
    input logic       cmd_frame_start,
    input logic       cmd_tx_load,
    input logic       cmd_rx_valid,
    input logic       cmd_frame_end,
    input logic       cmd_frame_error,
    input logic       cmd_refused
);
  import elver_jtag_tap_ref_pkg::*;

  // Cycles after reset before the history registers are meaningful.
  localparam int unsigned SETTLE_CYCLES = 2;

  // Synchronizer model with the reset values of the page (TCK 0, TMS 1,
  // TRST_N 0) and the TCK edge flop.
  logic       tck_meta;
  logic       tck_sync;
  logic       tck_prev;
  logic       tms_meta;
  logic       tms_sync;
  logic       trst_meta;
  logic       trst_sync;
  logic [1:0] settle_q;
  logic       in_frame_q;

  logic       test_reset;
  logic       tck_rise;
  logic       tck_fall;
  logic       settled;
  logic       in_shift;
  logic       in_dr_frame_state;
  logic       leaving_dr;

  always_comb begin
    test_reset = !trst_sync;
    tck_rise = tck_sync && !tck_prev && !test_reset;
    tck_fall = !tck_sync && tck_prev && !test_reset;
    settled = settle_q == 2'(SETTLE_CYCLES);
    in_shift = tap_state == ST_SHIFT_IR || tap_state == ST_SHIFT_DR;
    in_dr_frame_state = tap_state == ST_SHIFT_DR || tap_state == ST_EXIT1_DR
        || tap_state == ST_PAUSE_DR || tap_state == ST_EXIT2_DR;
    leaving_dr = tck_rise && tms_sync && (tap_state == ST_EXIT1_DR || tap_state == ST_EXIT2_DR);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tck_meta   <= 1'b0;
      tck_sync   <= 1'b0;
      tck_prev   <= 1'b0;
      tms_meta   <= 1'b1;
      tms_sync   <= 1'b1;
      trst_meta  <= 1'b0;
      trst_sync  <= 1'b0;
      settle_q   <= 2'd0;
      in_frame_q <= 1'b0;
    end else begin
      tck_meta  <= jtag_tck_i;
      tck_sync  <= tck_meta;
      tck_prev  <= tck_sync;
      tms_meta  <= jtag_tms_i;
      tms_sync  <= tms_meta;
      trst_meta <= jtag_trst_ni;
      trst_sync <= trst_meta;
      if (!settled) settle_q <= settle_q + 2'd1;
      if (cmd_frame_end || cmd_frame_error) in_frame_q <= 1'b0;
      else if (cmd_frame_start) in_frame_q <= 1'b1;
    end
  end

  // ----------------------------------------------------- TAP states
  a_tap_rise_successor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && tck_rise |=> tap_state == tap_successor(
      $past(tap_state), $past(tms_sync)
  ))
  else $error("TAP state is not the successor chosen by TMS");

  a_tap_hold_between_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && !tck_rise && !test_reset |=> $stable(
      tap_state
  ))
  else $error("TAP state changed without a detected TCK rise");

  a_tap_test_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && test_reset |=> tap_state == ST_RESET)
  else $error("test reset did not force Test-Logic-Reset");

  // --------------------------------------------------------- TDO
  a_tdo_oe_on_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && tck_fall |=> jtag_tdo_oe_o == $past(
      in_shift
  ))
  else $error("TDO enable after a TCK fall is not Shift-IR/Shift-DR");

  a_tdo_oe_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && !tck_fall && !test_reset |=> $stable(
      jtag_tdo_oe_o
  ) && $stable(
      jtag_tdo_o
  ))
  else $error("TDO or its enable changed without a detected TCK fall");

  a_tdo_oe_test_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && test_reset |=> !jtag_tdo_oe_o && !jtag_tdo_o)
  else $error("test reset left TDO enabled");

  // From the fall after entering Shift-xR to the fall after leaving it: the
  // state can only be Shift-xR or the Exit1-xR it left to.
  a_tdo_oe_shift_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && jtag_tdo_oe_o |-> in_shift || tap_state == ST_EXIT1_IR
        || tap_state == ST_EXIT1_DR)
  else $error("TDO enabled outside Shift-IR/Shift-DR");

  a_tdo_zero_undriven :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled && !jtag_tdo_oe_o |-> !jtag_tdo_o)
  else $error("TDO not 0 while not enabled");

  // ------------------------------------------------- command port
  a_cmd_start_outside_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_frame_start |-> !in_frame_q)
  else $error("frame_start inside a frame");

  a_cmd_start_loads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_frame_start |-> cmd_tx_load)
  else $error("frame_start without tx_load");

  a_cmd_start_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && cmd_frame_start |-> tck_rise && tap_state == ST_CAPTURE_DR)
  else $error("frame_start not at a Capture-DR rise");

  a_cmd_load_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_tx_load |-> cmd_frame_start || (in_frame_q && tck_rise && tap_state == ST_SHIFT_DR))
  else $error("tx_load outside a Shift-DR rise of a frame");

  a_cmd_byte_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_tx_load && !cmd_frame_start |=> cmd_rx_valid)
  else $error("no byte cycle after the eighth bit");

  a_cmd_rx_after_byte :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled && cmd_rx_valid |-> $past(
      cmd_tx_load
  ) && !$past(
      cmd_frame_start
  ))
  else $error("rx_valid without the eighth bit of a byte");

  a_cmd_rx_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_rx_valid |-> in_frame_q && !cmd_frame_start)
  else $error("rx_valid outside a frame");

  a_cmd_end_in_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_frame_end || cmd_frame_error |-> in_frame_q)
  else $error("frame end or error outside a frame");

  a_cmd_end_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cmd_frame_end && cmd_frame_error))
  else $error("frame_end and frame_error together");

  a_cmd_end_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled && cmd_frame_end |-> leaving_dr)
  else $error("frame_end not on the rise into Update-DR");

  a_cmd_error_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && cmd_frame_error |-> leaving_dr || test_reset)
  else $error("frame_error neither into Update-DR nor by test reset");

  a_cmd_frame_states :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && in_frame_q |-> in_dr_frame_state)
  else $error("a frame is active outside the DR column");

  a_cmd_frame_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settled && in_frame_q && (leaving_dr || test_reset) |-> cmd_frame_end || cmd_frame_error)
  else $error("a frame left the DR column without an end or an error");

  a_cmd_never_refuses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_refused)
  else $error("the JTAG front end raised refused");

endmodule
