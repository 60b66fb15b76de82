# Equivalence of mutant R09 of the drain engine's AHB master: line 88 of
# elver_drain_ahb.sv with (hresp_i == HRESP_SPLIT) changed to (hresp_i >= HRESP_SPLIT). The gate is a copy of the
# file under build/eqy/ with that one change; run from the repository root:
#   eqy -f -d build/eqy/R09 tests/mutants/R09.eqy

[gold]
read_slang rtl/elver_pkg.sv rtl/elver_ram_1r1w.sv rtl/drain/elver_drain_pkg.sv rtl/drain/elver_drain_cfg_if.sv rtl/drain/elver_drain_xfer_if.sv rtl/drain/elver_drain_ring_level.sv rtl/drain/elver_drain_regs.sv rtl/drain/elver_drain_ctrl.sv rtl/drain/elver_drain_ahb.sv rtl/drain/elver_drain_top.sv --top elver_drain_top
prep -top elver_drain_top

[gate]
exec -- mkdir -p build/eqy
exec -expect-stdout end_retry.*hresp_i.==.HRESP_SPLIT -- sed -n 88p rtl/drain/elver_drain_ahb.sv
exec -expect-return 0 -- sed -e '88s/==/>=/2' rtl/drain/elver_drain_ahb.sv > build/eqy/R09_elver_drain_ahb.sv
exec -expect-stdout ^1$ -- diff rtl/drain/elver_drain_ahb.sv build/eqy/R09_elver_drain_ahb.sv | grep -c '^>'
read_slang rtl/elver_pkg.sv rtl/elver_ram_1r1w.sv rtl/drain/elver_drain_pkg.sv rtl/drain/elver_drain_cfg_if.sv rtl/drain/elver_drain_xfer_if.sv rtl/drain/elver_drain_ring_level.sv rtl/drain/elver_drain_regs.sv rtl/drain/elver_drain_ctrl.sv build/eqy/R09_elver_drain_ahb.sv rtl/drain/elver_drain_top.sv --top elver_drain_top
prep -top elver_drain_top

# One partition: every matched register is a cut point, so the proof is of
# the next-state and output functions, for any state.
[collect *]
group *

[strategy sat]
use sat
depth 1
