# Capture FIFO pointer order, occupancy, whole pairs and counted drops, proved by k-induction.
[options]
mode prove
timeout 120
depth 8

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_push_if.sv elver_capr_if.sv elver_mtest_if.sv elver_ram_1r1w.sv elver_cap_fifo.sv elver_cap_fifo_fv.sv --top elver_cap_fifo_fv
prep -top elver_cap_fifo_fv

[files]
rtl/elver_pkg.sv
rtl/elver_push_if.sv
rtl/elver_capr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_ram_1r1w.sv
rtl/elver_cap_fifo.sv
formal/elver_cap_fifo_fv.sv
