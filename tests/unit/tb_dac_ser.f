rtl/elver_pkg.sv
rtl/elver_dac_if.sv
rtl/elver_dac_ser.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_dac_ser.sv
