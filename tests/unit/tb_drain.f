rtl/elver_pkg.sv
rtl/elver_ram_1r1w.sv
rtl/drain/elver_drain_pkg.sv
rtl/drain/elver_drain_cfg_if.sv
rtl/drain/elver_drain_xfer_if.sv
rtl/drain/elver_drain_ring_level.sv
rtl/drain/elver_drain_regs.sv
rtl/drain/elver_drain_ctrl.sv
rtl/drain/elver_drain_ahb.sv
rtl/drain/elver_drain_top.sv
-f rtl/checkers/drain_checkers.f
tests/unit/tb_drain.sv
