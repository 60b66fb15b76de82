rtl/elver_pkg.sv
rtl/elver_time_if.sv
rtl/elver_tload_if.sv
rtl/elver_timebase.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_timebase.sv
