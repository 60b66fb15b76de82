rtl/checkers/elver_jtag_tap_ref_pkg.sv
rtl/checkers/elver_jtag_chk.sv
rtl/checkers/elver_cmd_arb_chk.sv
rtl/checkers/jtag_binds.sv
