rtl/elver_cmd_if.sv
rtl/elver_sync.sv
rtl/jtag/elver_jtag_pkg.sv
rtl/jtag/elver_jtag_tap_ctrl.sv
rtl/jtag/elver_jtag_tap.sv
rtl/jtag/elver_cmd_arb.sv
rtl/jtag/elver_jtag_top.sv
