rtl/checkers/elver_apb_slave_chk.sv
rtl/checkers/elver_tsync_chk.sv
rtl/checkers/elver_tsync_cover_chk.sv
rtl/checkers/tsync_binds.sv
