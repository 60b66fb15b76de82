# Cover run of the host port harness: CS release mid-byte, a byte after it, program write, refused write, RUN, refused RUN.
[options]
mode cover
timeout 150
# The longest cover, a WRITE_WORD refused while running, needs a RUN frame
# and a five-byte frame at two cycles a bit: over 100 steps. Every cover here
# stays reachable at any later step, so the solver starts at step 108.
skip 108
depth 116

[engines]
btor btormc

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
