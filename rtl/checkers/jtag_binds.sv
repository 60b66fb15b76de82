// Attaches the JTAG front-end checker to every instance of the TAP (its
// pins, command port and TAP state) and the arbiter checker to the arbiter.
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

bind elver_cmd_arb elver_cmd_arb_chk u_cmd_arb_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .frame_start     ({jtag.frame_start, spi.frame_start}),
    .tx_load         ({jtag.tx_load, spi.tx_load}),
    .rx_valid        ({jtag.rx_valid, spi.rx_valid}),
    .spi_rx_byte     (spi.rx_byte),
    .jtag_rx_byte    (jtag.rx_byte),
    .frame_end       ({jtag.frame_end, spi.frame_end}),
    .frame_error     ({jtag.frame_error, spi.frame_error}),
    .refused_in      ({jtag.refused, spi.refused}),
    .spi_tx_byte     (spi.tx_byte),
    .jtag_tx_byte    (jtag.tx_byte),
    .core_frame_start(core.frame_start),
    .core_tx_load    (core.tx_load),
    .core_tx_byte    (core.tx_byte),
    .core_rx_valid   (core.rx_valid),
    .core_rx_byte    (core.rx_byte),
    .core_frame_end  (core.frame_end),
    .core_frame_error(core.frame_error),
    .core_refused    (core.refused),
    .abort           (abort_o)
);
