rtl/elver_pkg.sv
rtl/elver_adc_if.sv
rtl/elver_adc_port.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_adc_port.sv
