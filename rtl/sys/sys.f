rtl/elver_pkg.sv
rtl/elver_cmd_if.sv
rtl/elver_prog_if.sv
rtl/elver_ctrl_if.sv
rtl/elver_instr_if.sv
rtl/elver_adc_if.sv
rtl/elver_dac_if.sv
rtl/elver_time_if.sv
rtl/elver_push_if.sv
rtl/elver_capr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_tload_if.sv
rtl/elver_sync.sv
rtl/elver_ram_1r1w.sv
rtl/elver_spi_slave.sv
rtl/elver_host_ctrl.sv
rtl/elver_seq_fetch.sv
rtl/elver_seq_exec.sv
rtl/elver_adc_port.sv
rtl/elver_dac_ser.sv
rtl/elver_timebase.sv
rtl/elver_cap_fifo.sv
rtl/elver_capr_switch.sv
rtl/elver_core.sv
rtl/drain/elver_drain_pkg.sv
rtl/drain/elver_drain_cfg_if.sv
rtl/drain/elver_drain_xfer_if.sv
rtl/drain/elver_drain_ring_level.sv
rtl/drain/elver_drain_regs.sv
rtl/drain/elver_drain_ctrl.sv
rtl/drain/elver_drain_ahb.sv
rtl/drain/elver_drain_top.sv
rtl/jtag/elver_jtag_pkg.sv
rtl/jtag/elver_jtag_tap_ctrl.sv
rtl/jtag/elver_jtag_tap.sv
rtl/jtag/elver_cmd_arb.sv
rtl/sys/elver_sys_pkg.sv
rtl/sys/elver_apb_dec.sv
rtl/sys/elver_sys_top.sv
