# HK limit monitor: no ACTIVE and no ALARM before PERSIST + 1 violations in a row, saturating counters, proved by k-induction.
[options]
mode prove
timeout 120
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang elver_pkg.sv elver_push_if.sv elver_hkmon_pkg.sv elver_hkmon_cfg_if.sv elver_hkmon_limit.sv elver_hkmon_eval.sv elver_hkmon_regs.sv elver_hkmon_top.sv elver_hkmon_limit_ref.sv elver_hkmon_fv.sv --top elver_hkmon_fv
prep -top elver_hkmon_fv

[files]
rtl/elver_pkg.sv
rtl/elver_push_if.sv
rtl/hkmon/elver_hkmon_pkg.sv
rtl/hkmon/elver_hkmon_cfg_if.sv
rtl/hkmon/elver_hkmon_limit.sv
rtl/hkmon/elver_hkmon_eval.sv
rtl/hkmon/elver_hkmon_regs.sv
rtl/hkmon/elver_hkmon_top.sv
rtl/checkers/elver_hkmon_limit_ref.sv
formal/elver_hkmon_fv.sv
