rtl/sys/elver_sys_pkg.sv
rtl/sys/elver_apb_dec.sv
-f rtl/checkers/sys_checkers.f
tests/unit/tb_unit_shell.sv
tests/unit/tb_apb_dec.sv
