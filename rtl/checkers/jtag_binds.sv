// Attaches the JTAG front-end checker to every instance of the TAP: its
// pins, its command port and the state of its TAP controller.
bind elver_jtag_tap elver_jtag_chk u_jtag_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .jtag_tck_i     (jtag_tck_i),
    .jtag_tms_i     (jtag_tms_i),
    .jtag_trst_ni   (jtag_trst_ni),
    .jtag_tdo_o     (jtag_tdo_o),
    .jtag_tdo_oe_o  (jtag_tdo_oe_o),
    .tap_state      (u_tap_ctrl.state_o),
    .cmd_frame_start(cmd.frame_start),
    .cmd_tx_load    (cmd.tx_load),
    .cmd_rx_valid   (cmd.rx_valid),
    .cmd_frame_end  (cmd.frame_end),
    .cmd_frame_error(cmd.frame_error),
    .cmd_refused    (cmd.refused)
);
