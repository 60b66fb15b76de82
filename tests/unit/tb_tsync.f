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
-f rtl/checkers/tsync_checkers.f
rtl/checkers/elver_timebase_chk.sv
rtl/checkers/timebase_binds.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_tsync_ref.sv
tests/unit/tb_tsync.sv
