# Drain engine control on the real capture FIFO: commit only after an OKAY end, RING_WR moved only by committed records, rewind to the commit pointer; k-induction.
[options]
mode prove
depth 6
timeout 120

[engines]
smtbmc yices

[script]
read_slang elver_pkg.sv elver_push_if.sv elver_capr_if.sv elver_mtest_if.sv elver_ram_1r1w.sv elver_cap_fifo.sv elver_drain_pkg.sv elver_drain_cfg_if.sv elver_drain_xfer_if.sv elver_drain_ring_level.sv elver_drain_ctrl.sv elver_drain_ctrl_fv.sv --top elver_drain_ctrl_fv
prep -top elver_drain_ctrl_fv

[files]
rtl/elver_pkg.sv
rtl/elver_push_if.sv
rtl/elver_capr_if.sv
rtl/elver_mtest_if.sv
rtl/elver_ram_1r1w.sv
rtl/elver_cap_fifo.sv
rtl/drain/elver_drain_pkg.sv
rtl/drain/elver_drain_cfg_if.sv
rtl/drain/elver_drain_xfer_if.sv
rtl/drain/elver_drain_ring_level.sv
rtl/drain/elver_drain_ctrl.sv
formal/elver_drain_ctrl_fv.sv
