// Attaches the external stop request checker to every instance of the
// sequencer core.
bind elver_core elver_ext_stop_chk u_ext_stop_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ext_stop_i      (ext_stop_i),
    .ctrl_run        (ctrl_bus.run),
    .ctrl_abort      (ctrl_bus.abort),
    .ctrl_state      (ctrl_bus.state),
    .instr_issue     (instr_bus.issue),
    .push_valid      (push_bus.push),
    .push_pair_second(push_bus.pair_second),
    .adc_oeb_ch_no   (adc_oeb_ch_no),
    .adc_oeb_hk_no   (adc_oeb_hk_no),
    .adc_smpclk_o    (adc_smpclk_o),
    .dac_sdo_o       (dac_sdo_o),
    .dac_sck_o       (dac_sck_o),
    .dac_sync_no     (dac_sync_no),
    .dac_cal_en_o    (dac_cal_en_o),
    .running_o       (running_o)
);
