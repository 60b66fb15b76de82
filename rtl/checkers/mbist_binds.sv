// Attaches the memory BIST checker and the APB slave protocol checker to
// every instance of the memory BIST top, through its flat ports, and its
// test-plan cover points.
bind elver_mbist_top elver_mbist_chk u_mbist_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .seq_running_i   (seq_running_i),
    .apb_psel_i      (apb_psel_i),
    .apb_penable_i   (apb_penable_i),
    .apb_pwrite_i    (apb_pwrite_i),
    .apb_paddr_i     (apb_paddr_i),
    .apb_pwdata_i    (apb_pwdata_i),
    .bist_start_i    (bist_start_i),
    .prog_test_mode_o(prog_test_mode_o),
    .prog_we_o       (prog_we_o),
    .prog_waddr_o    (prog_waddr_o),
    .prog_wdata_o    (prog_wdata_o),
    .prog_raddr_o    (prog_raddr_o),
    .cap_test_mode_o (cap_test_mode_o),
    .cap_we_o        (cap_we_o),
    .cap_waddr_o     (cap_waddr_o),
    .cap_wdata_o     (cap_wdata_o),
    .cap_raddr_o     (cap_raddr_o)
);

bind elver_mbist_top elver_apb_slave_chk u_apb_slave_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .psel   (apb_psel_i),
    .penable(apb_penable_i),
    .pwrite (apb_pwrite_i),
    .paddr  (apb_paddr_i),
    .pwdata (apb_pwdata_i),
    .prdata (apb_prdata_o),
    .pready (apb_pready_o),
    .pslverr(apb_pslverr_o)
);

bind elver_mbist_top elver_mbist_cover_chk u_cover_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .seq_running_i(seq_running_i),
    .bist_start_i (bist_start_i),
    .apb_psel_i   (apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i (apb_pwrite_i),
    .apb_paddr_i  (apb_paddr_i),
    .apb_pwdata_i (apb_pwdata_i),
    .test_mode    (prog_test_mode_o || cap_test_mode_o),
    .op_valid     (u_ctrl.op_valid_q),
    .op_pos       (u_ctrl.pos_q),
    .result       (bist_result_o)
);
