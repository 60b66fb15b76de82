// Attaches the HK limit monitor checker, the APB slave protocol checker and
// the test-plan cover points to every instance of elver_hkmon_top. The
// checkers read the register block's flags and enables and the
// configuration interface between the two units.
bind elver_hkmon_top elver_hkmon_chk u_hkmon_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .obs_push       (obs_push_i),
    .obs_pair_first (obs_pair_first_i),
    .obs_pair_second(obs_pair_second_i),
    .obs_tag        (obs_tag_i),
    .obs_payload    (obs_payload_i),
    .apb_psel       (apb_psel_i),
    .apb_penable    (apb_penable_i),
    .apb_pwrite     (apb_pwrite_i),
    .apb_paddr      (apb_paddr_i),
    .apb_pwdata     (apb_pwdata_i),
    .apb_pready     (apb_pready_o),
    .apb_pslverr    (apb_pslverr_o),
    .alarm          (u_regs.alarm_q),
    .active         (cfg_bus.active),
    .lim_en         (cfg_bus.lim_en),
    .irq_en         (u_regs.irq_en_q),
    .stop_en        (u_regs.stop_en_q),
    .persist        (cfg_bus.persist),
    .fmt_signed     (cfg_bus.fmt_signed),
    .low            (cfg_bus.low),
    .high           (cfg_bus.high),
    .hyst           (cfg_bus.hyst),
    .vcount         (cfg_bus.vcount),
    .alarm_o        (alarm_o),
    .irq_o          (irq_o),
    .stop_o         (stop_o)
);

bind elver_hkmon_top elver_apb_slave_chk u_apb_slave_chk (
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

bind elver_hkmon_top elver_hkmon_cover_chk u_cover_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .obs_push       (obs_push_i),
    .obs_pair_first (obs_pair_first_i),
    .obs_pair_second(obs_pair_second_i),
    .obs_tag        (obs_tag_i),
    .obs_payload    (obs_payload_i),
    .apb_psel       (apb_psel_i),
    .apb_penable    (apb_penable_i),
    .apb_pwrite     (apb_pwrite_i),
    .apb_paddr      (apb_paddr_i),
    .apb_pwdata     (apb_pwdata_i),
    .apb_pready     (apb_pready_o),
    .apb_pslverr    (apb_pslverr_o),
    .alarm          (u_regs.alarm_q),
    .active         (cfg_bus.active),
    .lim_en         (cfg_bus.lim_en),
    .persist        (cfg_bus.persist),
    .fmt_signed     (cfg_bus.fmt_signed),
    .low            (cfg_bus.low),
    .high           (cfg_bus.high),
    .hyst           (cfg_bus.hyst),
    .vcount         (cfg_bus.vcount),
    .stop_o         (stop_o)
);
