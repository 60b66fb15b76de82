# Cover run of the time-sync harness: a sync load, one on a due tick, one lost to a host load, a host load in the decision cycle.
[options]
mode cover
timeout 120
depth 20

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_sync.sv elver_time_if.sv elver_tload_if.sv elver_timebase.sv elver_tsync_pkg.sv elver_tsync_cfg_if.sv elver_tsync_filter.sv elver_tsync_ctrl.sv elver_tsync_regs.sv elver_tsync_top.sv elver_tsync_fv.sv --top elver_tsync_fv
prep -top elver_tsync_fv

[files]
rtl/elver_pkg.sv
rtl/elver_sync.sv
rtl/elver_time_if.sv
rtl/elver_tload_if.sv
rtl/elver_timebase.sv
rtl/tsync/elver_tsync_pkg.sv
rtl/tsync/elver_tsync_cfg_if.sv
rtl/tsync/elver_tsync_filter.sv
rtl/tsync/elver_tsync_ctrl.sv
rtl/tsync/elver_tsync_regs.sv
rtl/tsync/elver_tsync_top.sv
formal/elver_tsync_fv.sv
