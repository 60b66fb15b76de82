# Cover run of the host port harness: CS release mid-byte, a byte after it, program write, refused write, RUN, refused RUN, a memory test while a record is held and a take after it.
[options]
mode cover
timeout 150
# The longest cover, a take in a STREAM frame after a memory test removed
# the record held, needs the command byte and byte 1 (the first take), then
# a whole five-byte record at two cycles a bit: step 114. Every cover here
# stays reachable at any later step (idle cycles first), so the solver
# starts at step 114.
skip 114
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
