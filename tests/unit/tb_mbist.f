-f rtl/mbist/mbist.f
-f rtl/checkers/mbist_checkers.f
tests/unit/tb_mbist_fault_pkg.sv
tests/unit/tb_mbist_ref_pkg.sv
tests/unit/mbist_faulty_ram.sv
tests/unit/tb_unit_shell.sv
tests/unit/tb_mbist.sv
