-f rtl/sys/sys.f
-f rtl/checkers/checkers.f
-f rtl/checkers/drain_checkers.f
-f rtl/checkers/jtag_checkers.f
-f rtl/checkers/sys_checkers.f
-f rtl/checkers/hkmon_checkers.f
-f rtl/checkers/tsync_checkers.f
-f rtl/checkers/mbist_checkers.f
tests/tb/tb_bench_pkg.sv
tests/tb/tb_spi_if.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_jtag_driver.sv
tests/unit/tb_jtag_ref.sv
+incdir+tests/tb
tests/tb/tb_sys.sv
tests/model/elver_model.c
