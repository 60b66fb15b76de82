# Drain engine AHB master against a free slave and arbiter: hold in wait states, SEQ order, no 1 KB crossing, HLOCK, two-cycle responses; k-induction.
[options]
mode prove
depth 6
timeout 120

[engines]
smtbmc yices

[script]
read_slang elver_drain_pkg.sv elver_drain_xfer_if.sv elver_drain_ahb.sv elver_drain_ahb_fv.sv --top elver_drain_ahb_fv
prep -top elver_drain_ahb_fv

[files]
rtl/drain/elver_drain_pkg.sv
rtl/drain/elver_drain_xfer_if.sv
rtl/drain/elver_drain_ahb.sv
formal/elver_drain_ahb_fv.sv
