# Formal proofs

Two SymbiYosys proofs of the key control properties of the specification.
Each harness module instantiates the units that drive the pins, leaves every
other input unconstrained and asserts one expression per property, with the
history kept in explicit registers. The first solver cycle is a reset cycle
(`assume (!rst_ni)`), so the proofs cover every state reachable from reset.
The same properties are written as concurrent SVA in `rtl/checkers/` and run
in every Verilator simulation.

Run from the repository root; the `.sby` files name their sources relative to
it, and the working directories go under `build/` (`make formal` runs every
`formal/*.sby` this way):

```
sby -f -d build/formal/elver_single_oe        formal/elver_single_oe.sby
sby -f -d build/formal/elver_single_oe_cover  formal/elver_single_oe_cover.sby
sby -f -d build/formal/elver_safe_state       formal/elver_safe_state.sby
sby -f -d build/formal/elver_safe_state_cover formal/elver_safe_state_cover.sby
```

Each run passes only when `sby` ends with `DONE (PASS, rc=0)`: for a proof
that means "successful proof by k-induction", for a cover run that every
cover statement was reached. Anything else (FAIL, UNKNOWN, ERROR, a time-out)
is a failure. The cover runs show that the proofs' antecedents are reachable,
so no proof passes vacuously.

## Single output enable (`elver_single_oe.sby`, `elver_single_oe_cover.sby`, `elver_single_oe_fv.sv`)

| | |
|---|---|
| design | `elver_adc_port` alone; `sel_req`, `sel_src`, `sample_req`, `safe`, `adc_data_i` and `rst_ni` free after the first cycle |
| property `a_single_oe` | at most one of the nine active-low enables (`adc_oeb_ch_no[7:0]`, `adc_oeb_hk_no`) is low, in every cycle: specification section 9 |
| property `a_break_before_make` | an enable goes low only after a cycle in which all nine were high (section 9) |
| engine | `smtbmc yices`, mode prove (k-induction), depth 8 |
| result | PASS, successful proof by k-induction; no strengthening needed |
| cover run | a channel enable low and the housekeeping enable low are both reached: PASS |

Concurrent SVA counterparts: `a_single_oe` and `a_break_before_make` in
`elver_top_chk`.

## Reset and ABORT to the safe state (`elver_safe_state.sby`, `elver_safe_state_cover.sby`, `elver_safe_state_fv.sv`)

The harness holds `elver_seq_exec`, `elver_adc_port` and `elver_dac_ser`, the
three units that drive the front-end pins; `elver_top` adds only wiring. The
instruction stream (valid, word with any opcode, field, PC and error), RUN,
ABORT, CLEAR_FLAGS, the time base, `trig_i` and `adc_data_i` are free, so the
proof does not rely on the fetch unit or the host controller. The safe state
is the one of specification section 7: every OE high, sample clock low, SYNC
high, DAC SCK low, SDO low, CAL_EN low.

| assertion | property |
|---|---|
| `a_reset_safe` | `rst_ni` sampled low on an edge: the pins are safe after that edge (section 7, reset on its first edge) |
| `a_abort_safe` | ABORT in a cycle in which the state is RUNNING: after the next edge the pins are safe and the state is ABORTED (section 7) |
| `a_abort_safe_held` | the pins are still safe one edge later, so the safe state is reached within two cycles and kept (specification, section 7, "Safe state") |
| `a_running_state` | `running_o` equals state == RUNNING (section 3 pin table); invariant that makes the proof inductive |
| `a_stopped_safe` | while the state is not RUNNING the pins are safe (section 7: the safe state is the state after every stop); invariant that makes the proof inductive and covers HALT and error halts |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove (k-induction), depth 12 |
| result | PASS, successful proof by k-induction |
| cover run | ABORT while running, ABORT in the middle of a DAC frame, ABORT while an OE is low, and a HALT to DONE are all reached: PASS |

Concurrent SVA counterparts in `elver_top_chk`: `a_safe_after_reset`,
`a_safe_after_abort`, `a_abort_state`, `a_safe_when_stopped`, `a_running_pin`.

## Fault checks

The proofs were checked against one-line faults applied to copies of the units
(never to the tree), each of which must make a proof fail:

| fault | failing assertion |
|---|---|
| the old channel enable not released on a source change | `a_single_oe` (and `a_break_before_make`, found first) |
| the HK enable driven low on SEL's issue edge, with no break edge | `a_break_before_make` |
| the safe request leaves the HK enable low | `a_stopped_safe` |
| the safe request leaves SYNC low | `a_abort_safe`, `a_stopped_safe` |
| a stop leaves CAL_EN set | `a_stopped_safe` |
| reset leaves SYNC unchanged | `a_reset_safe` |
| `running_o` lags the state by one cycle | `a_running_state` |
