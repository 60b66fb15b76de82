rtl/checkers/elver_jtag_chk.sv
rtl/checkers/jtag_binds.sv
