// Attaches the AHB master and APB slave protocol checkers to every instance
// of the drain engine, through its flat ports and the start of each
// transaction, and the control unit's commit and rewind checker.
bind elver_drain_top elver_ahb_master_chk u_ahb_master_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .xfer_start     (xfer_bus.start),
    .xfer_start_addr(xfer_bus.start_addr),
    .xfer_beats     (xfer_bus.beats),
    .hbusreq        (ahb_hbusreq_o),
    .hlock          (ahb_hlock_o),
    .hgrant         (ahb_hgrant_i),
    .htrans         (ahb_htrans_o),
    .hburst         (ahb_hburst_o),
    .hsize          (ahb_hsize_o),
    .haddr          (ahb_haddr_o),
    .hwrite         (ahb_hwrite_o),
    .hwdata         (ahb_hwdata_o),
    .hprot          (ahb_hprot_o),
    .hready         (ahb_hready_i),
    .hresp          (ahb_hresp_i)
);

bind elver_drain_top elver_apb_slave_chk u_apb_slave_chk (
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

bind elver_drain_ctrl elver_drain_ctrl_chk u_drain_ctrl_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .take      (cap_take_o),
    .head_valid(cap_head_valid_i),
    .flush     (cap_flush_i),
    .commit    (cap_commit_o),
    .rewind    (cap_rewind_o),
    .xfer_start(xfer.start),
    .xfer_done (xfer.done),
    .xfer_fail (xfer.fail),
    .ring_reset(cfg.ring_reset),
    .ring_size (cfg.ring_size),
    .wr_idx    (cfg.wr_idx),
    .wr_wrap   (cfg.wr_wrap),
    .written   (cfg.written),
    .seq_next  (cfg.seq_next)
);
