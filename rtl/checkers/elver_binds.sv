// Attaches the elver-seq checkers to the design: the top-level checker reads
// the flat pins and interface signals; the unit checkers (fetch, RAM, FIFO,
// host controller, SPI slave) bind to their units, so every bench that lists
// the checkers gets them with the unit.
bind elver_core elver_top_chk u_top_chk (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .adc_oeb_ch_no         (adc_oeb_ch_no),
    .adc_oeb_hk_no         (adc_oeb_hk_no),
    .adc_smpclk_o          (adc_smpclk_o),
    .dac_sdo_o             (dac_sdo_o),
    .dac_sck_o             (dac_sck_o),
    .dac_sync_no           (dac_sync_no),
    .dac_cal_en_o          (dac_cal_en_o),
    .running_o             (running_o),
    .error_o               (error_o),
    .fail_o                (fail_o),
    .cap_avail_o           (cap_avail_o),
    .ctrl_run              (ctrl_bus.run),
    .ctrl_abort            (ctrl_bus.abort),
    .ctrl_clear_flags      (ctrl_bus.clear_flags),
    .ctrl_run_ok           (ctrl_bus.run_ok),
    .ctrl_state            (ctrl_bus.state),
    .ctrl_fail_flag        (ctrl_bus.fail_flag),
    .ctrl_late_flag        (ctrl_bus.late_flag),
    .ctrl_trig_timeout_flag(ctrl_bus.trig_timeout_flag),
    .instr_valid           (instr_bus.valid),
    .instr_op              (instr_bus.instr.op),
    .instr_issue           (instr_bus.issue),
    .instr_flush           (instr_bus.flush),
    .push_valid            (push_bus.push),
    .push_pair_first       (push_bus.pair_first),
    .push_pair_second      (push_bus.pair_second),
    .capr_head_valid       (capr_bus.head_valid),
    .capr_take             (capr_bus.take),
    .capr_commit           (capr_bus.commit),
    .capr_rewind           (capr_bus.rewind),
    .capr_clear_fifo       (capr_bus.clear_fifo),
    .capr_clear_flags      (capr_bus.clear_flags),
    .capr_level            (capr_bus.level),
    .capr_overflow         (capr_bus.overflow),
    .cmd_frame_start       (cmd.frame_start),
    .cmd_tx_load           (cmd.tx_load),
    .cmd_rx_valid          (cmd.rx_valid),
    .cmd_frame_end         (cmd.frame_end),
    .cmd_frame_error       (cmd.frame_error),
    .adc_sel_req           (adc_bus.sel_req),
    .adc_sel_src           (adc_bus.sel_src),
    .adc_sample_req        (adc_bus.sample_req),
    .adc_safe              (adc_bus.safe),
    .adc_cur_src           (adc_bus.cur_src),
    .adc_hk_sel_o          (adc_hk_sel_o),
    .dac_start             (dac_bus.start),
    .dac_busy              (dac_bus.busy)
);

bind elver_seq_fetch elver_seq_fetch_chk u_seq_fetch_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .inner_valid (inner_valid_q),
    .inner_start (inner_q.start),
    .inner_last  (inner_q.last),
    .outer_valid (outer_valid_q),
    .outer_start (outer_q.start),
    .outer_last  (outer_q.last),
    .flush       (instr.flush),
    .issue       (instr.issue),
    .d_valid     (instr.valid),
    .d_pc        (instr.instr.pc),
    .fly_valid   (fly_valid_q),
    .fly_pc      (fly_pc_q),
    .fly_written (fly_written_q),
    .fly_is_loop (is_loop),
    .fly_err     (fly_instr.err),
    .host_access (host_access),
    .rd_pending  (rd_pending_q),
    .ram_conflict(u_prog_ram.u_ram_chk.conflict_q)
);

// Both memories: the RAM checker flags a read of the address written on the
// same edge through whichever port owns the memory; the users' checkers
// (fetch above, FIFO below) assert that such a word is never used.
bind elver_ram_1r1w elver_ram_1r1w_chk #(
    .AW(AW)
) u_ram_chk (
    .clk_i       (clk_i),
    .we_i        (we_i),
    .waddr_i     (waddr_i),
    .raddr_i     (raddr_i),
    .test_mode_i (test_mode_i),
    .test_we_i   (test_we_i),
    .test_waddr_i(test_waddr_i),
    .test_raddr_i(test_raddr_i),
    .array_we    (array_we),
    .array_waddr (array_waddr),
    .array_raddr (array_raddr)
);

bind elver_cap_fifo elver_cap_fifo_chk u_cap_fifo_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .push_valid        (push.push),
    .push_pair_first   (push.pair_first),
    .push_pair_second  (push.pair_second),
    .capr_take         (capr.take),
    .capr_commit       (capr.commit),
    .capr_rewind       (capr.rewind),
    .capr_clear_fifo   (capr.clear_fifo),
    .mem_test          (mem_test_i),
    .capr_flush        (capr.flush),
    .capr_clear_flags  (capr.clear_flags),
    .capr_head_valid   (capr.head_valid),
    .capr_level        (capr.level),
    .capr_overflow     (capr.overflow),
    .capr_dropped_count(capr.dropped_count),
    .capr_pending      (capr.pending),
    .wr_ptr            (wr_ptr_q),
    .rd_ptr            (rd_ptr_q),
    .cm_ptr            (cm_ptr_q),
    .cm_ptr_next       (cm_ptr_next),
    .ram_we            (u_ram.we_i),
    .ram_conflict      (u_ram.u_ram_chk.conflict_q)
);

// The core's seq_busy_o and the memory test seen by both memory owners.
bind elver_core elver_seq_busy_chk u_seq_busy_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .seq_busy_o    (seq_busy_o),
    .ctrl_state    (ctrl_bus.state),
    .ctrl_run      (ctrl_bus.run),
    .ctrl_run_ok   (ctrl_bus.run_ok),
    .prog_test_mode(mtest_prog.test_mode),
    .cap_test_mode (mtest_cap.test_mode),
    .fetch_mem_test(u_seq_fetch.mem_test_i),
    .fifo_mem_test (u_cap_fifo.mem_test_i)
);

bind elver_host_ctrl elver_host_chk u_host_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_frame_start (cmd.frame_start),
    .cmd_rx_valid    (cmd.rx_valid),
    .cmd_rx_byte     (cmd.rx_byte),
    .cmd_frame_end   (cmd.frame_end),
    .cmd_frame_error (cmd.frame_error),
    .prog_wr_en      (prog.wr_en),
    .prog_rd_req     (prog.rd_req),
    .ctrl_run        (ctrl.run),
    .ctrl_abort      (ctrl.abort),
    .ctrl_clear_flags(ctrl.clear_flags),
    .ctrl_run_ok     (ctrl.run_ok),
    .ctrl_state      (ctrl.state),
    .time_load       (tbase.load),
    .capr_clear_fifo (capr.clear_fifo)
);

bind elver_spi_slave elver_spi_slave_chk u_spi_slave_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sck_sync       (sck_sync),
    .cs_n_sync      (cs_n_sync),
    .cmd_frame_start(cmd.frame_start),
    .cmd_rx_valid   (cmd.rx_valid),
    .cmd_frame_end  (cmd.frame_end),
    .cmd_frame_error(cmd.frame_error)
);

// Test-plan cover points (the specification's "Test plan"); they read the
// core's interfaces and a few stage internals that have no interface.
bind elver_core elver_cover_chk u_cover_chk (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cmd_frame_start    (cmd.frame_start),
    .cmd_rx_valid       (cmd.rx_valid),
    .cmd_rx_byte        (cmd.rx_byte),
    .cmd_frame_end      (cmd.frame_end),
    .cmd_frame_error    (cmd.frame_error),
    .ctrl_run_ok        (ctrl_bus.run_ok),
    .ctrl_state         (ctrl_bus.state),
    .instr_op           (instr_bus.instr.op),
    .instr_loop_count   (instr_bus.instr.field[elver_pkg::LOOP_CNT_W-1:0]),
    .instr_issue        (instr_bus.issue),
    .x_op               (u_seq_exec.x_op_q),
    .x_first            (u_seq_exec.x_first_q),
    .x_running          (u_seq_exec.running_q),
    .x_cnt_one          (u_seq_exec.cnt_one),
    .x_trig_rise        (u_seq_exec.trig_rise),
    .x_time_reached     (u_seq_exec.time_reached),
    .x_time_equal       (u_seq_exec.time_equal),
    .x_fine_minus_target(u_seq_exec.fine_minus_target),
    .x_at_boundary      (u_seq_exec.at_boundary),
    .x_abort_stop       (u_seq_exec.abort_stop),
    .x_d_halt           (u_seq_exec.d_halt),
    .x_d_fault          (u_seq_exec.d_fault),
    .x_fault_stop       (u_seq_exec.fault_stop),
    .x_err_code         (u_seq_exec.d_err_code),
    .time_fine          (time_bus.fine),
    .f_fly_valid        (u_seq_fetch.fly_valid_q),
    .f_drop             (u_seq_fetch.drop),
    .f_fold             (u_seq_fetch.fold),
    .f_loop_ok          (u_seq_fetch.loop_ok),
    .f_inner_more       (u_seq_fetch.inner_more),
    .f_outer_hit        (u_seq_fetch.outer_hit),
    .f_outer_more       (u_seq_fetch.outer_more),
    .push_valid         (push_bus.push),
    .push_pair_first    (push_bus.pair_first),
    .fifo_accept        (u_cap_fifo.accept),
    .fifo_drop          (u_cap_fifo.drop),
    .fifo_commit_ok     (u_cap_fifo.commit_ok),
    .capr_level         (capr_bus.level),
    .capr_rewind        (capr_bus.rewind),
    .capr_pending       (capr_bus.pending)
);
