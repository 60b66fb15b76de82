-f rtl/jtag/jtag.f
-f rtl/checkers/jtag_checkers.f
tests/unit/tb_unit_shell.sv
tests/unit/tb_jtag_arb.sv
