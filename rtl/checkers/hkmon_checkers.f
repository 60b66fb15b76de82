rtl/checkers/elver_apb_slave_chk.sv
rtl/checkers/elver_hkmon_limit_ref.sv
rtl/checkers/elver_hkmon_chk.sv
rtl/checkers/elver_hkmon_cover_chk.sv
rtl/checkers/hkmon_binds.sv
