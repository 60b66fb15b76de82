rtl/checkers/elver_apb_slave_chk.sv
rtl/checkers/elver_mbist_chk.sv
rtl/checkers/elver_mbist_cover_chk.sv
rtl/checkers/mbist_binds.sv
