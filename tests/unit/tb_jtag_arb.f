rtl/elver_cmd_if.sv
rtl/jtag/elver_jtag_pkg.sv
rtl/jtag/elver_cmd_arb.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_jtag_arb.sv
