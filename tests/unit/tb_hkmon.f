-f rtl/hkmon/hkmon.f
tests/unit/tb_hkmon_ref.sv
tests/unit/tb_hkmon.sv
