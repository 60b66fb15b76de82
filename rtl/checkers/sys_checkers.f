rtl/checkers/elver_apb_dec_chk.sv
rtl/checkers/elver_sys_hooks_chk.sv
rtl/checkers/sys_binds.sv
