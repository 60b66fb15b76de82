rtl/checkers/elver_ext_stop_chk.sv
rtl/checkers/ext_stop_binds.sv
