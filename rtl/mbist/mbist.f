rtl/elver_pkg.sv
rtl/elver_mtest_if.sv
rtl/mbist/elver_mbist_pkg.sv
rtl/mbist/elver_mbist_cfg_if.sv
rtl/mbist/elver_mbist_regs.sv
rtl/mbist/elver_mbist_ctrl.sv
rtl/mbist/elver_mbist_top.sv
