# Equivalence of mutant R20 of the drain engine's AHB master: line 162 of
# elver_drain_ahb.sv with (next_beat_q == '0) changed to (next_beat_q <= '0). The gate is a copy of the
# file under build/eqy/ with that one change; run from the repository root:
#   eqy -f -d build/eqy/R20 tests/mutants/R20.eqy

[gold]
read_slang rtl/elver_pkg.sv rtl/elver_ram_1r1w.sv rtl/drain/elver_drain_pkg.sv rtl/drain/elver_drain_cfg_if.sv rtl/drain/elver_drain_xfer_if.sv rtl/drain/elver_drain_ring_level.sv rtl/drain/elver_drain_regs.sv rtl/drain/elver_drain_ctrl.sv rtl/drain/elver_drain_ahb.sv rtl/drain/elver_drain_top.sv --top elver_drain_top
prep -top elver_drain_top

[gate]
exec -- mkdir -p build/eqy
exec -expect-stdout next_beat_q.==.'0 -- sed -n 162p rtl/drain/elver_drain_ahb.sv
exec -expect-return 0 -- sed -e '162s/==/<=/' rtl/drain/elver_drain_ahb.sv > build/eqy/R20_elver_drain_ahb.sv
exec -expect-stdout ^1$ -- diff rtl/drain/elver_drain_ahb.sv build/eqy/R20_elver_drain_ahb.sv | grep -c '^>'
read_slang rtl/elver_pkg.sv rtl/elver_ram_1r1w.sv rtl/drain/elver_drain_pkg.sv rtl/drain/elver_drain_cfg_if.sv rtl/drain/elver_drain_xfer_if.sv rtl/drain/elver_drain_ring_level.sv rtl/drain/elver_drain_regs.sv rtl/drain/elver_drain_ctrl.sv build/eqy/R20_elver_drain_ahb.sv rtl/drain/elver_drain_top.sv --top elver_drain_top
prep -top elver_drain_top

# One partition: every matched register is a cut point, so the proof is of
# the next-state and output functions, for any state.
[collect *]
group *

[strategy sat]
use sat
depth 1
