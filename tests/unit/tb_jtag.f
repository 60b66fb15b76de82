rtl/elver_cmd_if.sv
rtl/elver_sync.sv
rtl/jtag/elver_jtag_pkg.sv
rtl/jtag/elver_jtag_tap_ctrl.sv
rtl/jtag/elver_jtag_tap.sv
rtl/jtag/elver_jtag_top.sv
rtl/checkers/elver_jtag_tap_ref_pkg.sv
rtl/checkers/elver_jtag_chk.sv
rtl/checkers/jtag_binds.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_jtag_driver.sv
tests/unit/tb_jtag_ref.sv
tests/unit/tb_jtag.sv
