# Cover run of the AHB master harness: RETRY, SPLIT and ERROR responses, a re-sent beat, a SEQ in a wait state, a resumed INCR, a whole burst and singles.
[options]
mode cover
depth 24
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
