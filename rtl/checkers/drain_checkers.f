rtl/checkers/elver_ahb_master_chk.sv
rtl/checkers/elver_apb_slave_chk.sv
rtl/checkers/elver_drain_ctrl_chk.sv
rtl/checkers/drain_binds.sv
