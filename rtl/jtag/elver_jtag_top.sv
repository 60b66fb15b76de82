// JTAG front end alone: the TAP with the host command port as flat ports,
// for a host controller on the same chip. Wiring only.
module elver_jtag_top
  import elver_jtag_pkg::*;
#(
    parameter logic [IDCODE_W-1:0] IDCODE_P = IDCODE_DEFAULT
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // JTAG pins
    input  logic       jtag_tck_i,
    input  logic       jtag_tms_i,
    input  logic       jtag_tdi_i,
    input  logic       jtag_trst_ni,
    output logic       jtag_tdo_o,
    output logic       jtag_tdo_oe_o,
    // host command port (elver_cmd_if, front end side)
    output logic       cmd_frame_start_o,
    output logic       cmd_tx_load_o,
    input  logic [7:0] cmd_tx_byte_i,
    output logic       cmd_rx_valid_o,
    output logic [7:0] cmd_rx_byte_o,
    output logic       cmd_frame_end_o,
    output logic       cmd_frame_error_o,
    output logic       cmd_refused_o
);

  // Alone, the TAP has no memory BIST: its MBIST register reads 0 and its
  // start pulse goes nowhere.
  localparam logic [MBIST_RESULT_W-1:0] NO_MBIST_RESULT = '0;

  elver_cmd_if cmd_bus ();
  logic bist_start_unused;

  elver_jtag_tap #(
      .IDCODE_P(IDCODE_P)
  ) u_jtag_tap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .jtag_tck_i   (jtag_tck_i),
      .jtag_tms_i   (jtag_tms_i),
      .jtag_tdi_i   (jtag_tdi_i),
      .jtag_trst_ni (jtag_trst_ni),
      .jtag_tdo_o   (jtag_tdo_o),
      .jtag_tdo_oe_o(jtag_tdo_oe_o),
      .bist_start_o (bist_start_unused),
      .bist_result_i(NO_MBIST_RESULT),
      .cmd          (cmd_bus.front)
  );

  assign cmd_frame_start_o = cmd_bus.frame_start;
  assign cmd_tx_load_o = cmd_bus.tx_load;
  assign cmd_bus.tx_byte = cmd_tx_byte_i;
  assign cmd_rx_valid_o = cmd_bus.rx_valid;
  assign cmd_rx_byte_o = cmd_bus.rx_byte;
  assign cmd_frame_end_o = cmd_bus.frame_end;
  assign cmd_frame_error_o = cmd_bus.frame_error;
  assign cmd_refused_o = cmd_bus.refused;

endmodule
