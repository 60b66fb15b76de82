# Memory BIST: no memory port driven outside test mode and no same-edge read and write of one address, proved by k-induction with every input free.
[options]
mode prove
timeout 120
depth 8

[engines]
smtbmc yices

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
