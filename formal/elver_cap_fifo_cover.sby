# Cover run of the capture FIFO harness: full, single and pair drops, whole pairs, clears, rewind, RAM conflict read.
[options]
mode cover
timeout 120
# A full FIFO takes the reset cycle and 64 pushes, so it exists from step 66
# on; every cover here stays reachable at any later step. Checking from step
# 66 spares the solver the unreachable bounds below it.
skip 66
depth 70

[engines]
btor btormc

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
