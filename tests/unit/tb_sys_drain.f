-f rtl/sys/sys.f
-f rtl/checkers/checkers.f
-f rtl/checkers/drain_checkers.f
tests/model/elver_model.c
tests/unit/tb_sys_drain.sv
