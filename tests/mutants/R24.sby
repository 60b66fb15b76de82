# Equivalence of mutant R24 of the drain engine's AHB master, line 266 of elver_drain_ahb.sv: (data_beat_q == last_beat_q) changed to (data_beat_q >= last_beat_q); k-induction. From the repository root: sby -f -d build/eqy/R24 tests/mutants/R24.sby
[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
exec -expect-stdout xfer.done.*data_beat_q.==.last_beat_q -- sed -n 266p elver_drain_ahb.sv
exec -expect-return 0 -- sed -e '266s/==/>=/' -e 's/^module.elver_drain_ahb$/module elver_drain_ahb_mut/' elver_drain_ahb.sv > elver_drain_ahb_mut.sv
exec -expect-stdout ^2$ -- diff elver_drain_ahb.sv elver_drain_ahb_mut.sv | grep -c '^>'
read_slang elver_drain_pkg.sv elver_drain_xfer_if.sv elver_drain_ahb.sv elver_drain_ahb_mut.sv elver_drain_ahb_fv.sv elver_drain_ahb_mut_fv.sv --top elver_drain_ahb_mut_fv
prep -top elver_drain_ahb_mut_fv

[files]
rtl/drain/elver_drain_pkg.sv
rtl/drain/elver_drain_xfer_if.sv
rtl/drain/elver_drain_ahb.sv
formal/elver_drain_ahb_fv.sv
formal/elver_drain_ahb_mut_fv.sv
