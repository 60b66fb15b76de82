-f rtl/elver.f
-f rtl/checkers/checkers.f
tests/unit/tb_unit_shell.sv
tests/unit/tb_ram_test_port.sv
