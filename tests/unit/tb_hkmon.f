-f rtl/hkmon/hkmon.f
-f rtl/checkers/hkmon_checkers.f
tests/unit/tb_hkmon_ref.sv
tests/unit/tb_hkmon.sv
