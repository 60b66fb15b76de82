rtl/elver_pkg.sv
rtl/elver_push_if.sv
rtl/hkmon/elver_hkmon_pkg.sv
rtl/hkmon/elver_hkmon_cfg_if.sv
rtl/hkmon/elver_hkmon_limit.sv
rtl/hkmon/elver_hkmon_eval.sv
rtl/hkmon/elver_hkmon_regs.sv
rtl/hkmon/elver_hkmon_top.sv
