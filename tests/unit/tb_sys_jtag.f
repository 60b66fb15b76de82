-f rtl/sys/sys.f
-f rtl/checkers/checkers.f
-f rtl/checkers/drain_checkers.f
-f rtl/checkers/jtag_checkers.f
tests/unit/tb_unit_shell.sv
tests/unit/tb_jtag_driver.sv
tests/unit/tb_jtag_ref.sv
tests/unit/tb_sys_jtag.sv
tests/model/elver_model.c
