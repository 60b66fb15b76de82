// Attaches the system-top checkers: the APB decoder's to every instance of
// the decoder, and the core hook rule between the BIST and the core to the
// system top.
bind elver_apb_dec elver_apb_dec_chk #(
    .REGION_PRESENT_P(REGION_PRESENT_P)
) u_apb_dec_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .psel       (apb_psel_i),
    .penable    (apb_penable_i),
    .pwrite     (apb_pwrite_i),
    .paddr      (apb_paddr_i),
    .pwdata     (apb_pwdata_i),
    .prdata     (apb_prdata_o),
    .pready     (apb_pready_o),
    .pslverr    (apb_pslverr_o),
    .slv_psel   (slv_psel_o),
    .slv_penable(slv_penable_o),
    .slv_pwrite (slv_pwrite_o),
    .slv_paddr  (slv_paddr_o),
    .slv_pwdata (slv_pwdata_o),
    .slv_prdata (slv_prdata_i),
    .slv_pready (slv_pready_i),
    .slv_pslverr(slv_pslverr_i)
);

bind elver_sys_top elver_sys_hooks_chk u_sys_hooks_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .seq_busy      (seq_busy),
    .prog_test_mode(mtest_prog_bus.test_mode),
    .cap_test_mode (mtest_cap_bus.test_mode)
);
