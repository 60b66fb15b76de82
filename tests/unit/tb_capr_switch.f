rtl/elver_pkg.sv
rtl/elver_capr_if.sv
rtl/elver_capr_switch.sv
tests/unit/tb_capr_switch.sv
