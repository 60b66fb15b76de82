// Attaches the APB slave protocol checker, the time-sync checker and the
// time-sync test-plan cover points to every instance of elver_tsync_top.
bind elver_tsync_top elver_apb_slave_chk #(
    .ADDR_W(APB_AW)
) u_apb_slave_chk (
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

bind elver_tsync_top elver_tsync_chk #(
    .NB_SECOND_DESYNC_P(NB_SECOND_DESYNC_P)
) u_tsync_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tload_load    (tload_load_o),
    .tload_coarse  (tload_coarse_o),
    .tload_fine    (tload_fine_o),
    .time_host_load(time_host_load_i),
    .desync_o      (desync_o),
    .det           (cfg_bus.det),
    .state         (cfg_bus.state),
    .accept        (cfg_bus.accept),
    .reject        (cfg_bus.reject),
    .miss          (cfg_bus.miss),
    .desync_ev     (cfg_bus.desync_ev),
    .desync_cnt    (cfg_bus.desync_cnt)
);

bind elver_tsync_top elver_tsync_cover_chk #(
    .FINE_DIV_P(FINE_DIV_P)
) u_cover_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tload_load    (tload_load_o),
    .time_host_load(time_host_load_i),
    .time_fine     (time_fine_i),
    .time_presc    (time_presc_i),
    .desync_o      (desync_o),
    .det           (cfg_bus.det),
    .state         (cfg_bus.state),
    .mode          (cfg_bus.mode),
    .edge_sel      (cfg_bus.edge_sel),
    .accept        (cfg_bus.accept),
    .reject        (cfg_bus.reject),
    .miss          (cfg_bus.miss),
    .desync_ev     (cfg_bus.desync_ev)
);
