# Cover run of the memory BIST harness: a test on both memories with a write and an M1 read is reachable from reset, and test mode is left again.
[options]
mode cover
timeout 120
# The first read of address 1 comes after the reset cycle, the start, the 64
# writes of M0 and the read and write of address 0: step 68 at the
# earliest. Every cover stays reachable at any later step.
skip 68
depth 72

[engines]
btor btormc

[script]
read_slang elver_pkg.sv elver_mtest_if.sv elver_mbist_pkg.sv elver_mbist_cfg_if.sv elver_mbist_regs.sv elver_mbist_ctrl.sv elver_mbist_top.sv elver_mbist_fv.sv --top elver_mbist_fv
prep -top elver_mbist_fv

[files]
rtl/elver_pkg.sv
rtl/elver_mtest_if.sv
rtl/mbist/elver_mbist_pkg.sv
rtl/mbist/elver_mbist_cfg_if.sv
rtl/mbist/elver_mbist_regs.sv
rtl/mbist/elver_mbist_ctrl.sv
rtl/mbist/elver_mbist_top.sv
formal/elver_mbist_fv.sv
