rtl/checkers/elver_top_chk.sv
rtl/checkers/elver_seq_fetch_chk.sv
rtl/checkers/elver_binds.sv
