# Host port behind free SPI pins and a free memory test: no program access while running, no byte and no command from a CS release mid-byte, commit and rewind only of a held record; k-induction.
[options]
mode prove
timeout 120
depth 12

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_cmd_if.sv elver_prog_if.sv elver_ctrl_if.sv elver_time_if.sv elver_capr_if.sv elver_instr_if.sv elver_adc_if.sv elver_dac_if.sv elver_push_if.sv elver_sync.sv elver_spi_slave.sv elver_host_ctrl.sv elver_seq_exec.sv elver_host_fv.sv --top elver_host_fv
prep -top elver_host_fv

[files]
rtl/elver_pkg.sv
rtl/elver_cmd_if.sv
rtl/elver_prog_if.sv
rtl/elver_ctrl_if.sv
rtl/elver_time_if.sv
rtl/elver_capr_if.sv
rtl/elver_instr_if.sv
rtl/elver_adc_if.sv
rtl/elver_dac_if.sv
rtl/elver_push_if.sv
rtl/elver_sync.sv
rtl/elver_spi_slave.sv
rtl/elver_host_ctrl.sv
rtl/elver_seq_exec.sv
formal/elver_host_fv.sv
