# Formal proofs

Eleven SymbiYosys proofs of the key control properties of the specifications,
each by k-induction (`mode prove`) with a cover run (`mode cover`) that shows
its antecedents are reachable from reset, so that no proof passes vacuously.
Each harness module instantiates the units under proof, leaves every other
input unconstrained except for the assumptions listed with the proof (each is
something the specification makes the environment guarantee, except the one
link that the fetch proof's free RAM data needs, stated there), and asserts one
expression per property, with the history kept in explicit registers. The
first solver cycle is a reset cycle (`assume (!rst_ni)`), so the proofs cover
every state reachable from reset. Where a property is about a unit's own
bookkeeping (FIFO pointers, loop stack, SPI bit count) the harness reads the
unit's internal names by hierarchical reference; renaming them breaks the
read, and the run fails. The same properties are written as concurrent SVA in
`rtl/checkers/` and run in every Verilator simulation that includes the
checkers.

`make formal` (part of CI through `.ci/run`) runs every `formal/*.sby` from
the repository root, with its working directory under `build/formal/`, and
prints one line per file: `PASS formal/NAME.sby (N s)` or `FAIL
formal/NAME.sby: STATUS (...)` with the log. A file passes only when `sby`
exits 0 and ends with `DONE (PASS, rc=0)`: for a proof that means "successful
proof by k-induction", for a cover run that every cover statement was
reached. Anything else fails the target: FAIL, UNKNOWN (the induction did not
close), ERROR, TIMEOUT (each `.sby` sets `timeout`; an outer limit of 300 s
per file catches a hang), a missing `sby`. The last run passed all 22 files;
its time is among the CI figures of the README. One file by hand:

```
sby -f -d build/formal/elver_cap_fifo formal/elver_cap_fifo.sby
```

| proof | files | engine | result | cover run |
|---|---|---|---|---|
| single output enable | `elver_single_oe.sby`, `elver_single_oe_cover.sby`, `elver_single_oe_fv.sv` | `smtbmc yices`, depth 8 | PASS | PASS |
| reset, ABORT and the external stop request to the safe state | `elver_safe_state.sby`, `elver_safe_state_cover.sby`, `elver_safe_state_fv.sv` | `smtbmc yices`, depth 12 | PASS | PASS |
| capture FIFO | `elver_cap_fifo.sby`, `elver_cap_fifo_cover.sby`, `elver_cap_fifo_fv.sv` | `smtbmc yices`, depth 8; cover `btor btormc`, steps 66 to 70 | PASS | PASS |
| fetch: loop stack, no fetch bubble | `elver_seq_fetch.sby`, `elver_seq_fetch_cover.sby`, `elver_seq_fetch_fv.sv` | `smtbmc yices`, depth 12; cover depth 14 | PASS | PASS |
| host port | `elver_host.sby`, `elver_host_cover.sby`, `elver_host_fv.sv` | `smtbmc yices`, depth 12; cover `btor btormc`, steps 114 to 116 | PASS | PASS |
| time sync driving the time base | `elver_tsync.sby`, `elver_tsync_cover.sby`, `elver_tsync_fv.sv` | `smtbmc yices`, depth 6; cover depth 20 | PASS | PASS |
| memory BIST test ports | `elver_mbist.sby`, `elver_mbist_cover.sby`, `elver_mbist_fv.sv` | `smtbmc yices`, depth 8; cover `btor btormc`, steps 68 to 72 | PASS | PASS |
| HK monitor: no alarm before the persistence count, saturating counters | `elver_hkmon.sby`, `elver_hkmon_cover.sby`, `elver_hkmon_fv.sv` | `smtbmc bitwuzla`, depth 8; cover depth 14 | PASS | PASS |
| drain engine AHB master | `elver_drain_ahb.sby`, `elver_drain_ahb_cover.sby`, `elver_drain_ahb_fv.sv` | `smtbmc yices`, depth 6; cover depth 24 | PASS | PASS |
| drain engine control on the capture FIFO | `elver_drain_ctrl.sby`, `elver_drain_ctrl_cover.sby`, `elver_drain_ctrl_fv.sv` | `smtbmc yices`, depth 6; cover depth 30 | PASS | PASS |
| command-port arbiter | `elver_cmd_arb.sby`, `elver_cmd_arb_cover.sby`, `elver_cmd_arb_fv.sv` | `smtbmc yices`, depth 4; cover depth 10 | PASS | PASS |

The FIFO and host port cover runs start checking at a late step (`skip`):
their deepest covers need a full FIFO (the reset cycle and 64 pushes) or a
STREAM frame's first take followed by a whole five-byte record at two cycles a
bit (step 114), and every cover there stays reachable at any later step.
Checking the bounds below, where the deep covers are unreachable, is slow: the
FIFO cover run without `skip` (and with `smtbmc`) had not passed step 41 after
ten minutes.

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

## Reset, ABORT and the external stop request to the safe state (`elver_safe_state.sby`, `elver_safe_state_cover.sby`, `elver_safe_state_fv.sv`)

The harness holds `elver_seq_exec`, `elver_adc_port` and `elver_dac_ser`, the
three units that drive the front-end pins; `elver_top` adds only wiring. The
instruction stream (valid, word with any opcode, field, PC and error), RUN,
ABORT, CLEAR_FLAGS, the external stop request `ext_stop_i` (specification,
section 17), the time base, `trig_i` and `adc_data_i` are free, so the
proof does not rely on the fetch unit or the host controller. The safe state
is the one of specification section 7: every OE high, sample clock low, SYNC
high, DAC SCK low, SDO low, CAL_EN low.

| assertion | property |
|---|---|
| `a_reset_safe` | `rst_ni` sampled low on an edge: the pins are safe after that edge (section 7, reset on its first edge) |
| `a_abort_safe` | ABORT in a cycle in which the state is RUNNING: after the next edge the pins are safe and the state is ABORTED (section 7) |
| `a_abort_safe_held` | the pins are still safe one edge later, so the safe state is reached within two cycles and kept (specification, section 7, "Safe state") |
| `a_ext_stop_safe` | `ext_stop_i` high with no ABORT in a cycle in which the state is RUNNING: after the next edge the pins are safe and the state is STOPPED (sections 7 and 17) |
| `a_ext_stop_safe_held` | the pins are still safe one edge later: the safe state within two cycles, kept |
| `a_ext_stop_abort_wins` | `ext_stop_i` and ABORT in the same running cycle: the state is ABORTED (section 17) |
| `a_ext_stop_idle` | `ext_stop_i` high while not running, with no RUN in that cycle: the state is unchanged after the edge ("high while not running: no effect") |
| `a_running_state` | `running_o` equals state == RUNNING (section 3 pin table); invariant that makes the proof inductive |
| `a_stopped_safe` | while the state is not RUNNING the pins are safe (section 7: the safe state is the state after every stop); invariant that makes the proof inductive and covers HALT and error halts |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove (k-induction), depth 12 |
| result | PASS, successful proof by k-induction |
| cover run | ABORT while running, ABORT in the middle of a DAC frame, ABORT while an OE is low, a HALT to DONE, and the external stop request while running, in the middle of a DAC frame, together with ABORT and while STOPPED are all reached: PASS |

Concurrent SVA counterparts in `elver_top_chk`: `a_safe_after_reset`,
`a_safe_after_abort`, `a_abort_state`, `a_safe_when_stopped`, `a_running_pin`;
for the external stop request, in `elver_ext_stop_chk` (bound into
`elver_core` by `rtl/checkers/ext_stop_binds.sv`, both listed in
`rtl/checkers/checkers.f`): `a_ext_stop_safe`,
`a_ext_stop_safe_held`, `a_ext_stop_state`, `a_ext_stop_abort_wins`,
`a_ext_stop_idle_no_effect`, and besides `a_ext_stop_no_issue` (nothing
issues in the request's cycle), `a_ext_stop_no_push` (no push after it but
a TSTAMP pair's fine record) and `a_stopped_only_by_request`. In `elver_top`
`ext_stop_i` is tied low; the system bench drives it (its hook and
cross-transport ABORT scenarios). The faults below were shown failing in the
proof; the checker's own firing on them was seen only with a stimulus that is
not in the tree, so it is not claimed here.

## Capture FIFO (`elver_cap_fifo.sby`, `elver_cap_fifo_cover.sby`, `elver_cap_fifo_fv.sv`)

The harness holds `elver_cap_fifo` with its RAM wrapper at CAP_DEPTH = 64: the
depth is a package constant, not a parameter of the unit, so the proof is at
the real depth. The reader (take, commit, rewind, CLEAR_FIFO, CLEAR_FLAGS) is
free, including the orders that the read rules of `elver_capr_if` say the FIFO
ignores. So is a memory test (specification, section 17): both memories' test
modes are free in every cycle, the FIFO's memory test input is their OR as
`elver_core` wires it, and the capture memory's test port (write enable,
addresses, data) is free. The *clear* of the references is CLEAR_FIFO or a
memory test: a memory test holds the FIFO empty as by a CLEAR_FIFO in every
cycle and keeps OVERFLOW and the dropped count. The push side is free but
shaped like exec's: one push a cycle, and the fine record of a TSTAMP pair
always in the cycle after its coarse record, with nothing else pushed then
(specification section 5, TSTAMP, and section 8, "FIFO"). "Stored" means the
RAM takes the record (its write enable).

| assertion | property (specification section 8, "FIFO") |
|---|---|
| `a_ptr_order_read`, `a_ptr_order_write` | commit <= read <= write pointer, modulo the pointer width, and write - commit <= CAP_DEPTH |
| `a_level_max` | the level (committed occupancy) never exceeds CAP_DEPTH |
| `a_level_ptrs` | the level equals write - commit; invariant that makes the proof inductive |
| `a_head_stored` | the head is valid only while an unread record is stored; invariant |
| `a_store_free_slot` | a record is written only into a slot that holds no uncommitted record |
| `a_accept_single` | a single record is stored exactly when level - c < CAP_DEPTH (c = 1 for a commit of a taken record in the same cycle), unless a clear discards it |
| `a_accept_pair` | a TSTAMP pair is stored at its coarse push exactly when level - c <= CAP_DEPTH - 2 |
| `a_pair_whole` | the fine record is stored exactly when its coarse record was: a pair is stored or dropped whole (a clear in the fine cycle discards it with the rest) |
| `a_cleared_no_store` | nothing is stored in a clear cycle, CLEAR_FIFO or memory test (a clear in the coarse cycle discards both records, not counted) |
| `a_flush_clear` | `flush` is high exactly in a clear cycle, so that both readers see every taken record go (sections 8 and 17) |
| `a_flush_empties` | after a clear cycle the level is 0, no record is taken (`pending` low) and the head is not valid |
| `a_dropped_count` | the dropped count equals a reference count of the records lost since the last CLEAR_FLAGS: one per single record not stored, two per pair not stored at its coarse push, none for a push discarded by a clear; clear first, then the event of the cycle; saturating at 0xFFFF; a memory test keeps it |
| `a_overflow_flag` | OVERFLOW is set exactly when a record was lost since the last CLEAR_FLAGS |
| `a_head_no_conflict` | the head is never valid with a word read on the edge that wrote its address (the RAM conflict case, see below) |

Together: every push is stored, counted as dropped with OVERFLOW set, or
discarded by a clear in its own cycle; a stored record stays until it is
committed or cleared, as long as the count is not saturated; and a memory
test clears the taken records as a CLEAR_FIFO does.

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 8 |
| result | PASS, successful proof by k-induction |
| cover run (`btor btormc`) | a full FIFO, a single record dropped, a pair dropped, a pair stored, a pair stored into exactly two free slots, a push stored with a commit at full, a clear in the fine cycle of a stored pair, a rewind of a taken record, a conflicting RAM read, a memory test (no CLEAR_FIFO) while a record is taken: PASS |
| assumptions | none beyond the push shape above, which is how exec builds its pushes; the memory test is free in every cycle, even while exec pushes (a superset of section 17's starts) |

Concurrent SVA counterparts in `elver_cap_fifo_chk` (bound into
`elver_cap_fifo`): `a_fifo_ptr_order_read`, `a_fifo_ptr_order_write`,
`a_fifo_level_max`, `a_fifo_level_ptrs`, `a_fifo_head_stored`,
`a_fifo_store_free_slot`, `a_fifo_accept_single`, `a_fifo_accept_pair`,
`a_fifo_pair_whole`, `a_fifo_clear_no_store`, `a_fifo_flush`,
`a_fifo_clear_empties`, `a_fifo_dropped_count`,
`a_fifo_overflow_flag`, `a_fifo_head_no_conflict`, with covers for the drops,
whole pairs, a store at full with a commit, a clear in the fine cycle, a
rewind and a conflict masked.

## Fetch unit: loop stack and no fetch bubble (`elver_seq_fetch.sby`, `elver_seq_fetch_cover.sby`, `elver_seq_fetch_fv.sv`)

The harness holds `elver_seq_fetch` with its program RAM wrapper. The RAM's
read data is cut free (`cutpoint` in the `.sby`): every read may return any
word, so the proof holds for any program memory contents, written or not.
Program writes and reads through `elver_prog_if` (address, data) are free
while the sequencer is idle. The execute stage is a model of the issue and
stop rules of `elver_seq_exec` (specification section 7) with every
instruction length free: X may complete in any running cycle (`x_done`
free), HALT or an error halt may stop at any issue point that has a D word,
ABORT may stop in any running cycle, and RUN is accepted only when exec's
`run_ok` would be (not running, not the cycle after a stop edge). "X
completes" is an issue point: the RUN cycle or a running cycle with `x_done`;
"in D" is `elver_instr_if.valid`.

| assertion | property |
|---|---|
| `a_no_bubble` | at every issue point D holds a word: no fetch bubble at RUN, after a loop redirect, a LOOP-0 or empty-body skip, or a CMPW operand, whatever the instruction lengths (specification section 6, "no instruction ever waits on fetch") |
| `a_run_word0` | the word in D at RUN is word 0 (section 7, idle prefetch) |
| `a_idle_word0` | while not running, D holds word 0 or nothing yet; invariant |
| `a_loop_depth_max` | at most two loops on the stack (section 6); structural with two entries, kept for the record |
| `a_loop_packed`, `a_loop_body`, `a_loop_nested` | an outer loop only under an inner one; a body's start not after its end; an inner loop strictly inside the outer one |
| `a_third_level_error` | a LOOP predecoded while two loops are active carries an error (LOOP_DEPTH, or one of higher priority), so it never issues and never enters the stack (section 6, loop errors) |
| `a_fetch_in_inner`, `a_fetch_in_outer` | the address being fetched lies inside every active loop body: an ENDLOOP word is folded, never fetched; invariants |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 12; cover run depth 14 |
| result | PASS, successful proof by k-induction |
| cover run | two active loops while running, a LOOP predecoded at a third level, back-to-back issue points with a loop redirect, two ENDLOOPs folded in one cycle, RUN three cycles after a program write, RUN in the first cycle it is accepted after a stop: PASS |

Assumptions (each something the host controller guarantees; the first three
are proved on it in the host port proof):

| assumption | reason |
|---|---|
| no program write or read while running or in the cycle RUN is decoded | section 12: WRITE_WORD and READ_WORD are refused while RUNNING; RUN and a program access are bytes of different frames (`a_no_write_running`, `a_no_read_running`, `a_no_access_at_run`) |
| no write and read in the same cycle | they act on bytes of different frames (`a_no_write_and_read`) |
| RUN at least three cycles after the cycle of a program access or of reset | the least the fetch unit needs (word 0 reaches D on the third edge; with two the proof fails); a RUN byte is a frame of its own, so the host gives at least seven (`a_run_quiet`) and in practice 16 or more |
| a word read from a written address is the ENDLOOP word exactly when the ENDLOOP map marks it | the abstraction's one link between the free read data and the unit: the written-word and ENDLOOP maps take the same writes as the RAM (same enable, address and data in `elver_seq_fetch`), and a write drops the word read in its own cycle. Not proved here: a version with the real memory (free initial contents, writes while idle) and the map consistency as an invariant over all 64 words was tried; its steps took about ten seconds each and it was not pursued |

Concurrent SVA counterparts in `elver_seq_fetch_chk` (bound into
`elver_seq_fetch`): `a_fetch_no_bubble` (D valid in every cycle from the first
issue after a restart until the flush: X may complete in any of them),
`a_fetch_run_word0`, `a_fetch_idle_word0`, `a_loop_depth_max`,
`a_loop_stack_packed`, `a_loop_body`, `a_loop_outer_body`, `a_loop_nested`,
`a_loop_third_level_error`, `a_fetch_in_inner`, `a_fetch_in_outer`; and in
`elver_top_chk`, `a_no_fetch_bubble` and `a_issue_valid` on the core's
instruction stream.

## Host port (`elver_host.sby`, `elver_host_cover.sby`, `elver_host_fv.sv`)

The harness holds `elver_spi_slave`, `elver_host_ctrl` and `elver_seq_exec`,
the last for the real run state (RUN, ABORT, `run_ok`, the state register).
The SPI pins are free in every cycle (no SCK rate, setup or hold is assumed),
and so are exec's instruction stream, the trigger, the time base, the
program read answer and the capture read side (head, level, flags,
`pending`). So is a memory test (specification, section 17): one free input,
high in any cycle, wired as `elver_core` wires a memory test, to exec's
memory test input (hence the host's) and to `flush` with the host's own
CLEAR_FIFO (`flush` = CLEAR_FIFO or memory test). A memory test may start in
any cycle in which `seq_busy_o` is low, so it may fall while a STREAM frame
holds a taken record. References written from the
specification, section 12, run beside the units: the pins through a
two-flop synchronizer (`elver_sync`, as the specification says), detected SCK
rises counted per frame, and the frame's bytes counted with its command
byte; a command acts in the byte cycle of its "acts" byte. A read-side
reference (section 12, Streaming) tracks whether the streamer holds a taken
record: a take of a valid head outside a flush holds one; its commit, or a
rewind, releases it; a flush removes it, and a take in a flush cycle holds
nothing (a rewind wins over a take of its cycle, read rules of
`elver_capr_if`).

| assertion | property (specification section 12) |
|---|---|
| `a_no_write_running` | no program write reaches the memory while the state is RUNNING ("A program write while running is refused with BUSY") |
| `a_no_read_running` | no program read reaches the fetch unit while running |
| `a_no_access_at_run` | no program write or read in the cycle RUN is decoded (it would land on RUN's issue edge) |
| `a_no_write_and_read` | a write and a read never in the same cycle |
| `a_run_quiet` | RUN is decoded at least seven cycles after a program access or reset |
| `a_commit_held`, `a_rewind_held` | a commit (a rewind) only while the streamer holds a taken record that it took outside a flush and has not committed or rewound since, and that no flush has removed: a STREAM frame that held a record when a memory test started neither commits nor rewinds it later (sections 8, 12 and 17) |
| `a_take_one_held` | a take of a valid head outside a flush while a record is held comes with that record's commit: one taken record at a time |
| `a_rewind_at_end` | a frame that ends while a record is held rewinds it, except in a flush cycle, where the flush has removed it |
| `a_byte_after_eight_bits` | a byte is presented exactly one cycle after the eighth detected SCK rise of its frame since the last byte boundary |
| `a_release_mid_byte` | a CS release after one to seven bits is a framing error, and only that |
| `a_release_at_boundary` | a CS release at a byte boundary is a frame end, and only that |
| `a_no_byte_after_release` | after a CS release mid-byte no byte is presented until a new frame starts: the partial byte is never delivered |
| `a_run_whole`, `a_abort_whole`, `a_clear_flags_whole`, `a_clear_fifo_whole` | RUN (when `run_ok` and not under memory test), ABORT, CLEAR_FLAGS and CLEAR_FIFO act exactly in the byte cycle of a complete command byte, byte 0 of its frame |
| `a_time_whole` | LOAD_TIME acts exactly on byte 6 of its own frame |
| `a_write_whole`, `a_read_whole` | a program write (read) leaves exactly on the edge after byte 4 (byte 1) of a WRITE_WORD (READ_WORD) frame, not while running nor under memory test, address below 64 |
| `a_released_cs_high`, `a_ref_*` | the references agree with the units' synchronizer, edge flops, bit count, byte index, pending commands, WRITE_WORD address and held record (`a_ref_taken`: the host controller's `taken_q`, by hierarchical reference); invariants that make the proof inductive |

So a CS release mid-byte delivers no byte and starts no command: a command
needs its complete last byte within its own frame, and a cut frame's
pending command never completes in a later frame.

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 12 |
| result | PASS, successful proof by k-induction |
| cover run (`btor btormc`) | a CS release after seven bits, a command byte decoded after a framing error, a program write, a WRITE_WORD refused while running, RUN, a RUN refused (not `run_ok`), a memory test (no CLEAR_FIFO) while a record is held (`c_flush_held`), and a take in the same STREAM frame after that flush removed the held record (`c_take_after_flush`, step 114: the next record's first byte): PASS |
| assumptions | none: every input is free, the memory test even while running (a superset of the starts that section 17 allows) |

Concurrent SVA counterparts: in `elver_host_chk` (bound into
`elver_host_ctrl`, ports only) `a_host_no_write_running`,
`a_host_no_read_running`, `a_host_no_access_at_run`,
`a_host_no_write_and_read`, `a_host_run_quiet`, `a_host_run_whole`,
`a_host_abort_whole`, `a_host_clear_flags_whole`, `a_host_clear_fifo_whole`,
`a_host_time_whole`, `a_host_write_whole`, `a_host_read_whole`; in
`elver_spi_slave_chk` (bound into `elver_spi_slave`, reading its synchronized
SCK and CS_n) `a_spi_byte_after_eight_bits`, `a_spi_release_mid_byte`,
`a_spi_release_at_boundary`, `a_spi_no_byte_after_release`. The read-side
properties have no counterpart in `elver_host_chk`; the nearest is
`elver_top_chk`'s count of taken records at the core's read port
(`a_commit_taken`, `a_take_within_level`), which covers whichever reader
owns the FIFO. `a_rewind_held`, `a_take_one_held` and `a_rewind_at_end` have
no concurrent SVA.

## Time sync driving the time base (`elver_tsync.sby`, `elver_tsync_cover.sby`, `elver_tsync_fv.sv`)

The harness holds `elver_tsync_top` with its time-load pins wired to an
`elver_timebase`, as the system top connects them. `sync_i`, the APB pins
and the host LOAD_TIME (load, coarse, fine) are free in every cycle, except
for the APB requester's rule that an access phase follows a setup phase with
the same address, direction and write data (AMBA 3 APB; the block decides
PSLVERR in the setup phase and writes in the access phase). The harness runs at FINE_DIV_P = 4 and
NB_SECOND_DESYNC_P = 3 (the properties do not depend on either; the small
values keep the time base's and the desync counter's compare logic small).
"Accepted" is the control unit's decision of the cycle, read by
hierarchical reference (`u_tsync.u_ctrl.accept`).

| assertion | property |
|---|---|
| `a_accept_request` | the time-load request is high exactly in the cycle after an accepted pulse with no host load in the decision cycle (time-sync page, sections 4 and 6) |
| `a_request_fine_zero` | the request's fine value is 0 (time-sync page, section 2) |
| `a_sync_load_zero` | after a request that no host load overrides, fine time and prescaler are 0 and coarse is the requested value (sequencer specification, sections 11 and 17) |
| `a_one_source` | after every edge the time base holds the value of exactly one source, the winner by priority host LOAD_TIME, time-load port, tick: never a mix of two loads, never a tick on top of a load (section 11) |
| `a_request_one_cycle` | the time-load request is never high in two cycles in a row (time-sync page, sections 2 and 10) |
| `a_one_event` | at most one of accepted, rejected and missed in a cycle (sections 5 and 7) |
| `a_desync_count`, `a_desync_pin` | `desync_o` is high exactly while DESYNC_CNT stands at NB_SECOND_DESYNC_P (section 8) |

Together: an accepted pulse whose load is not lost leaves fine time and
prescaler at 0 on the edge after its request (edge L = d+2), and at most one
load source acts on an edge.

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 6; cover run depth 20 |
| result | PASS, successful proof by k-induction; no strengthening needed |
| cover run | a sync load, a sync load on a due tick (the tick lost), a port load lost to a host load on the same edge, a host load in the decision cycle of an accepted pulse, desync (step 16): PASS |
| assumptions | the APB access-phase rule above; without it `a_request_one_cycle` does not close (UNKNOWN): an access that changes its address after the setup phase writes FILTER while ARMED, and a pulse can then be detected in two cycles in a row |

Concurrent SVA counterparts: in `elver_tsync_chk` (bound into
`elver_tsync_top`) `a_ts_load_after_accept`, `a_ts_load_one_cycle`,
`a_ts_fine_zero`, `a_ts_coarse_held`, `a_ts_one_event`, `a_ts_desync_count`; in `elver_timebase_chk` (bound into
`elver_timebase` by `timebase_binds.sv`) `a_tb_one_source`,
`a_tb_load_restarts_presc`, `a_tb_host_flag`, `a_tb_port_loaded`,
`a_tb_port_outputs`. `tb_tsync` and `tb_timebase` run both checkers.

Fault checks, each on its own copy of the RTL:

| fault (deliberate test bug) | proof | SVA fired (bench) | bench |
|---|---|---|---|
| the load request ignores a host load in the decision cycle (`load_go = accept`) | FAIL, `a_accept_request` (step 4; UNKNOWN at depth 4, hence depth 6) | `a_ts_load_after_accept` (`tb_tsync`) | `tb_tsync`: `tload_load_o` and the time base differ from the reference |
| the request's fine value is the prescaler, not 0 | FAIL, `a_request_fine_zero` | `a_ts_fine_zero` (`tb_tsync`) | `tb_tsync`: `tload_fine_o` |
| an accepted pulse clears the desync count but not `desync_o` | UNKNOWN, `a_desync_count` | `a_ts_desync_accept_clears`, `a_ts_desync_count` (`tb_tsync`) | `tb_tsync`: `desync_o` |
| the glitch filter one cycle short (`filter_len - 2`; at FILTER 1 the target wraps to the count's limit) | UNKNOWN, `a_request_one_cycle` | none fired before the bench's end | `tb_tsync`: `tload_load_o`, `irq_o` |
| the time base lets the port's load win over a host load on the same edge (and then neither acts) | FAIL, `a_one_source` | `a_tb_one_source`, `a_tb_load_restarts_presc` (`tb_tsync`, run on past the first error); `tb_timebase` stops first at its own compare | `tb_timebase`: prescaler; `tb_tsync`: the time base |

## Memory BIST test ports (`elver_mbist.sby`, `elver_mbist_cover.sby`, `elver_mbist_fv.sv`)

The harness holds `elver_mbist_top` (controller and APB registers). Every
input is free after the reset cycle: the APB slave port (any order of PSEL,
PENABLE, address and data, legal or not), the JTAG start, the sequencer's
running input and the read data of both memories, so the proof holds for
any configuration, any start sequence and any memory contents or faults.

| assertion | property |
|---|---|
| `a_prog_quiet_idle`, `a_cap_quiet_idle` | with a memory's `test_mode` low, its write enable, write address, write data and read address are 0: the controller drives no memory port outside test mode (memory BIST page, section 2; sequencer specification, section 17) |
| `a_prog_no_same_edge`, `a_cap_no_same_edge` | in test mode a write cycle never reads the address it writes (sequencer specification, section 15: the macros leave that read undefined) |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove (k-induction), depth 8 |
| result | PASS, successful proof by k-induction; no strengthening needed |
| cover run (`btor btormc`) | both memories in test mode, a test write, a read of element M1 at address 1 (after the 64 writes of M0: step 68 at the earliest, hence `skip 68`), test mode left again after a test: PASS |
| assumptions | none: every input is free |

Concurrent SVA counterparts in `elver_mbist_chk` (bound into
`elver_mbist_top` by `rtl/checkers/mbist_binds.sv`): `a_prog_quiet_idle`,
`a_cap_quiet_idle`, `a_prog_no_same_edge`, `a_cap_no_same_edge`; the same
checker also holds the operation encoding of the page's section 6
(`a_prog_write_raddr`, `a_cap_write_raddr`, `a_prog_read_quiet`,
`a_cap_read_quiet`), the lockstep of the two memories (`a_lockstep`), test
mode entered only on the edge after an accepted start (`a_test_mode_on_start`:
never while the sequencer runs), reset ending a test (`a_reset_ends_test`)
and test mode from a flop (`a_test_mode_flop`: its value one step after the
falling edge equals its value one step after the rising edge, so a
combinational path from an input that moves at the falling edge shows; an
input moving at another time would not). The APB protocol is
`elver_apb_slave_chk`, bound into `elver_mbist_top` as `u_apb_slave_chk`.
`tb_mbist` runs all of them.

Fault checks (deliberate test bugs, each a one-line change to a copy of
`rtl/mbist/elver_mbist_ctrl.sv` under `build/`, never to the product; the
proof and `tb_mbist` with the checkers bound, run on past the first error):

| fault (old text -> new text) | proof | `tb_mbist` and checkers |
|---|---|---|
| write cycles read the written address: `(issue_write ? ~issue_pos.addr : issue_pos.addr)` -> `(issue_write ? issue_pos.addr : issue_pos.addr)` | FAIL (base case), `a_prog_no_same_edge`, `a_cap_no_same_edge` | `a_prog_no_same_edge`, `a_prog_write_raddr`; bench: `prog_raddr` in cycle 214 |
| M4 runs up: `return (elem == ELEM_M3) \|\| (elem == ELEM_M4);` -> `return (elem == ELEM_M3);` | PASS (not a port-quiet or conflict property) | bench: `prog_raddr` and `prog_waddr` at the start of M4 (cycle 662) |
| the idle program port drives an address: `prog_waddr_q <= '0;` (the not-in-test branch) -> `prog_waddr_q <= issue_pos.addr;` | FAIL (base case and induction), `a_prog_quiet_idle` | `a_prog_quiet_idle`; bench: `prog_idle_port` |
| both memories failing in one compare record the capture memory: `first_mem_q <= !prog_fail;` -> `first_mem_q <= cap_fail;` | PASS (not a port property) | bench: `bist_result` (FIRST_FAIL.MEM) after the shared stuck-at fault |
| test mode combinational from the start: `assign mt_prog.test_mode = prog_test_mode_q;` -> `assign mt_prog.test_mode = prog_test_mode_q \|\| accept;` | PASS (the port-quiet properties hold: the port values stay flops) | `a_test_mode_flop`, then `a_test_mode_on_start`; the bench's own compare (at the falling edge, before its inputs propagate) does not see it |

## HK monitor: no alarm before the persistence count (`elver_hkmon.sby`, `elver_hkmon_cover.sby`, `elver_hkmon_fv.sv`)

The harness holds `elver_hkmon_top` with every input free: the observation
port (any record, any tag, pair flags) and the APB port (any PSEL, PENABLE,
address and data in any cycle). Per limit it runs `elver_hkmon_limit_ref`
(`rtl/checkers/`, written from the HK monitor page, section 6): the
violation and back-inside compare in the input's format and the number of
violating samples of that input in a row while the limit is enabled
(saturating at 16). ALARM, LIM_EN and the configuration are read from the
register block, ACTIVE and the run from each limit unit, by hierarchical
reference.

| assertion | property (HK monitor page, section 6) |
|---|---|
| `a_onset_after_run` | a limit's ACTIVE rises only on the edge after a sample of its input that violates it with the limit enabled and completes PERSIST + 1 violations in a row |
| `a_alarm_after_run` | a limit's ALARM flag rises only after such a sample, or after a cycle in which its violation was ACTIVE with the limit enabled (which itself rose only after such a sample) |
| `a_run_within_streak` | the design's run is never longer than the reference's count of violations in a row; invariant that makes the proof inductive |
| `a_alarm_pin` | `alarm_o` is the OR of ALARM AND LIM_EN (section 7) |
| `a_count_saturates` | a violation counter at 0xFFFF stays at 0xFFFF unless a CLEAR of it acts in that cycle: it saturates and never wraps (section 5, VCOUNT). Its antecedent (65,535 counted samples) lies beyond any cover depth; `tb_hkmon` reaches it (`cov_count_saturated`) |

| | |
|---|---|
| engine | `smtbmc bitwuzla`, mode prove (k-induction), depth 8 (the base case reaches an onset with PERSIST 1: a CFG and a LIM_EN write, then two samples); about 8 s, where `smtbmc yices` took 36 s of processor time |
| result | PASS, successful proof by k-induction |
| cover run | the alarm pin rising, an onset with PERSIST 0 on HK0's low limit and with PERSIST 1 on HK0's high limit in two's complement: PASS |
| assumptions | none: every input is free after the reset cycle |

Concurrent SVA counterparts in `elver_hkmon_chk` (bound into
`elver_hkmon_top` by `rtl/checkers/hkmon_binds.sv`, with its own instances of
the reference limit): `a_onset_after_run`, `a_alarm_after_run`, `a_alarm_pin`,
`a_count_saturates`;
besides `a_irq_pin`, `a_stop_onset`, `a_stop_after_record`,
`a_stop_one_cycle`, `a_active_ends`, `a_disabled_idle`, `a_alarm_sticky`,
`a_alarm_set_wins`, `a_count_saturates`, `a_count_step`, `a_count_cause`,
`a_count_counts` and `a_count_clear`. They run in `tb_hkmon`.

## Drain engine AHB master (`elver_drain_ahb.sby`, `elver_drain_ahb_cover.sby`, `elver_drain_ahb_fv.sv`)

The harness holds `elver_drain_ahb` alone. HGRANT, HREADY and HRESP are
free in every cycle; so are the buffer words. Transactions are started as
the control unit starts them (drain engine specification, section 6): only
while none is in progress, of 1 to 8 records of 8 bytes, a burst of 8 on a
64-byte slot, singles never past the end of their slot. The one assumption
on the slave is the AMBA 2 AHB two-cycle response: a non-OKAY response to
our data phase ends only after a first cycle with HREADY low and the same
HRESP, and that first cycle is followed by its second with HREADY high. The
one-cycle non-OKAY response that breaks this rule (section 7, last rules) is
left to `tb_drain`.

| assertion | property (drain engine specification, section 7) |
|---|---|
| `a_hold_in_wait` | on an edge with HREADY low HTRANS, HADDR, HBURST and HWDATA keep their values, except in the first cycle of a two-cycle response |
| `a_cancel_in_second_cycle` | in the second cycle of a RETRY, SPLIT or ERROR response HTRANS is IDLE and HADDR, HBURST, HWDATA are held |
| `a_idle_after_response` | no address phase after an edge on which our data phase ends non-OKAY |
| `a_request_after_retry`, `a_retry_resent` | after a RETRY or SPLIT HBUSREQ and HLOCK are high with HTRANS IDLE (a new request), and the next address phase is a NONSEQ of the retried beat's address |
| `a_seq_follows` | a SEQ continues the last completed address phase (NONSEQ or SEQ, not SINGLE) with the same HBURST at address + 4 |
| `a_seq_in_kb`, `a_seq_in_slot`, `a_incr16_aligned` | no SEQ on a 1 KB (nor a 64-byte) boundary, an INCR16 starts on a slot: with `a_seq_follows` no burst crosses a 1 KB boundary |
| `a_lock_before_nonseq`, `a_locked_address`, `a_lock_to_last`, `a_lock_with_request` | HLOCK (with HBUSREQ) is high in the cycle before every NONSEQ and in every address phase, and falls only after the edge that completes the transaction's last address phase or ends an ERROR |
| `a_owns_bus`, `a_no_busy` | an address phase only with HGRANT at the last HREADY edge; BUSY never driven |
| `a_inv_*` | the master's state, beat counters, base address and data phase agree with the harness's bus history; invariants that make the proof inductive |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 6 |
| result | PASS, successful proof by k-induction |
| cover run | a first RETRY and a first SPLIT cycle, an ERROR end, a re-sent beat, a SEQ held in a wait state, a resumed INCR, a whole burst, three or more singles completed, HLOCK falling after the last beat: PASS |

Concurrent SVA counterparts in `elver_ahb_master_chk` (bound into
`elver_drain_top`): `a_hold_in_wait`, `a_control_held`, `a_wdata_held`,
`a_cancel_on_response`, `a_cancel_holds`, `a_no_address_after_response`,
`a_request_after_retry`, `a_retry_resent`, `a_seq_follows`, `a_seq_in_slot`,
`a_seq_in_kb`, `a_incr16_aligned`, `a_lock_before_nonseq`,
`a_locked_transfer`, `a_lock_to_last`, `a_lock_with_request`, `a_owns_bus`,
`a_no_busy`. The checker reads the flat port and, for `a_lock_to_last`, the
start address and beat count of each transaction.

`elver_drain_ahb_mut_fv.sv` is no proof of its own: it runs this harness
with a one-line mutant of the master in lockstep, for the equivalence proofs
of the mutants R18 and R24 (`tests/mutants/README.md`), and `make formal`
does not run it.

## Drain engine control (`elver_drain_ctrl.sby`, `elver_drain_ctrl_cover.sby`, `elver_drain_ctrl_fv.sv`)

The harness holds `elver_drain_ctrl` with its burst buffer on the real
`elver_cap_fifo` (its memory-test port tied off, `test_mode` low), the
engine owning the FIFO. The push side is free and shaped like exec's (as in
the capture FIFO proof); CLEAR_FIFO, CLEAR_FLAGS, EN, OWNER, FLUSH,
ERR_CLR, IDLE_TIME, the sequencer's running flag, and the AHB master's
completion and ERROR are free. The register block's rules are the
assumptions (drain engine specification, sections 3 and 5): RING_BASE,
RING_SIZE and SEQ change only while idle (EN 0, not busy), a ring write
restarts the ring, RING_RD moves only to a valid position forward of the
old one and not past WR; the master reports one completion or ERROR per
transaction, only while one is in progress.

The engine sees a FIFO clear only as `cap_flush_i`, the FIFO's `flush`, and
the references count taken, held and due records with `flush` as their
clear (drain engine specification, section 6: "in a cycle with
`cap_flush_i` = 1"). The free CLEAR_FIFO raises it in any cycle, so a
memory test's flush, which reaches the engine the same way, is within the
proof. A run with the FIFO's memory test input free as well, on a copy of
the harness, passed too (proof and cover run).

| assertion | property (drain engine specification, section 6) |
|---|---|
| `a_commit_after_okay` | `cap_commit_o` is high exactly in the cycles e .. e+n-1 after an edge e on which a transaction of n records ends OKAY and was not voided by a FIFO clear: no commit before its transaction ends OKAY, none after an ERROR, none after a clear |
| `a_wr_by_commit`, `a_written_by_commit` | RING_WR (index and wrap bit) and WRITTEN change only on the edge of such a completion, by its n records, wrapping at the ring's capacity 8 x RING_SIZE; or restart with the ring |
| `a_rewind_after_error` | `cap_rewind_o` is high exactly in the cycle after an ERROR end of a transaction not voided |
| `a_rewind_records`, `a_rewind_seq` | in that cycle the FIFO's taken records (read pointer - commit pointer) are exactly the transaction's, and SEQ is back at its first record's number |
| `a_rewind_to_commit` | after the rewind edge the FIFO's read pointer equals its commit pointer |
| `a_inv_*` | ring indices inside the ring, fill within the free records and the slot, the engine's held count equal to the FIFO's taken records, fill, void flag, first sequence number and commit counter equal to the harness's; invariants |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 6 |
| result | PASS, successful proof by k-induction |
| cover run | the eight commits of a burst, a rewind of taken records, RING_WR wrapping at the end of the ring, a voided completion, a FIFO clear during the commits: PASS |

Concurrent SVA counterparts in `elver_drain_ctrl_chk` (bound into
`elver_drain_ctrl`, its ports and the two interfaces): `a_commit_after_okay`,
`a_wr_by_commit` (with WRITTEN), `a_rewind_after_error`, `a_rewind_records`
(with SEQ). The FIFO pointer part of the rewind (`a_rewind_to_commit`) has no
SVA counterpart in the drain checkers, which do not see the FIFO; in
`tb_drain` the FIFO is the bench's model.

## Command-port arbiter (`elver_cmd_arb.sby`, `elver_cmd_arb_cover.sby`, `elver_cmd_arb_fv.sv`)

The harness holds `elver_cmd_arb` between two free front ends and a free
core byte. Each front end keeps the command-port event rules of
`elver_cmd_if` (the assumptions): a frame starts with a `tx_load` outside a
frame; bytes, loads and one end or framing error come only inside it, never
in its start cycle. The harness's reference follows the JTAG front end
specification, section 9, and the system page, section 3.

| assertion | property |
|---|---|
| `a_one_owner`, `a_owner_reg` | at most one front end owns the port; the arbiter's owner register is the reference's |
| `a_core_start`, `a_core_load`, `a_core_byte`, `a_core_byte_value`, `a_core_end`, `a_core_error` | only the owner's events reach the core (a granted start in its own cycle), with the owner's byte |
| `a_no_refused_byte` | no byte of a refused frame reaches the core: a refused frame never starts a command |
| `a_core_refused` | the `refused` pulse in the cycle of each refused start (and the front ends' own) |
| `a_spi_tx`, `a_jtag_tx` | each front end sees 0xFF while the other owns the port or its own frame is refused, else the core's byte |
| `a_abort_only_cmd_byte`, `a_abort_refused_only` | `abort_o` is high exactly in the byte cycle of the command byte (the first complete byte) of a refused frame when it is 0x31: never for a later byte, never for a granted frame |
| `a_inv_*` | the arbiter's refused and command-byte flags are the reference's; invariants |

| | |
|---|---|
| engine | `smtbmc yices`, mode prove, depth 4 |
| result | PASS, successful proof by k-induction |
| cover run | a tie, an owner's end with the other's start in one cycle, a cross-transport ABORT from SPI and from JTAG, one after the owner's frame has ended, an ABORT byte later in a refused frame, a regrant while a refused frame goes on: PASS |

Concurrent SVA counterparts in `elver_cmd_arb_chk` (bound into
`elver_cmd_arb` from `jtag_binds.sv`): `a_arb_one_owner`, `a_arb_core_start`,
`a_arb_owner_events`, `a_arb_byte_value`, `a_arb_refused_pulse`,
`a_arb_refusal_bytes`, `a_arb_abort_cmd_byte`.

## RAM read conflicts

The SRAM macros behind `elver_ram_1r1w` leave a read of the address written
on the same edge undefined (the wrapper's model returns X there, random
under Verilator's x-assign). `elver_ram_1r1w_chk`, bound into every
`elver_ram_1r1w`, records `conflict_q`: the read data of this cycle comes
from such a read. The users' checkers assert that the word is never used:

| user | assertion | use |
|---|---|---|
| fetch unit (`elver_seq_fetch_chk`) | `a_fetch_no_conflict_word` | the word in flight, read from a written address, is predecoded into D, P or the loop stack |
| fetch unit (`elver_seq_fetch_chk`) | `a_host_read_no_conflict_word` | the word answers a host READ_WORD |
| capture FIFO (`elver_cap_fifo_chk`) | `a_fifo_head_no_conflict` | the FIFO head (host streaming, a drain engine) shows the word |

A conflicting read that nobody uses is allowed and happens: the FIFO reads
the slot being written when the head is empty (head masked), and a program
write drops the fetch unit's word in flight (covers `c_fifo_conflict_masked`,
`c_fetch_conflict_dropped`, `c_conflict_read`). The FIFO's case is also
proved (`a_head_no_conflict` above). A word read from an unwritten program
address is replaced by zero in the fetch unit, so its data is not used either.

The flag follows the port that owns the memory (specification, section 17,
memory test port): in a cycle with `test_mode` high the test port's write
enable and addresses, otherwise the functional ones. The same checker
asserts that the wrapper presents exactly those to its array or macros
(`a_ram_port_select`) and that a memory test controller never reads the
address it writes on the same edge (`a_ram_test_no_conflict`). The FIFO
checker takes as its clear the host's CLEAR_FIFO or a memory test of either
memory, as the FIFO does, and asserts `flush` equal to it and the FIFO empty
after it (`a_fifo_flush`, `a_fifo_clear_empties`). `elver_seq_busy_chk`
(bound into `elver_core`) asserts `seq_busy_o` high exactly while RUNNING or
in the cycle of an accepted RUN (`a_seq_busy`), no RUN accepted under memory
test or in the two cycles after it (`a_mem_test_refuses_run`) and the memory
test seen by fetch and FIFO (`a_mem_test_owners`). `elver_sys_hooks_chk`
(bound into `elver_sys_top`, list `rtl/checkers/sys_checkers.f`) asserts that
neither `test_mode` rises on the edge after a cycle with `seq_busy_o` high
(`a_sys_test_mode_after_busy`, `a_sys_cap_test_mode_after_busy`) and that
`seq_busy_o` is never high under memory test (`a_sys_no_busy_in_test`).
These properties have no formal proof.

## Fault checks

Deliberate test bugs, each applied to its own copy of the tree (never to the
product): the proof of the unit must fail on it, and the new concurrent SVA
must fire in a simulation with the checkers bound. FAIL is a counterexample
trace from reset within the proof's depth; UNKNOWN is a failed induction step
where the base case is too short to reach the fault (a full FIFO, a
five-byte SPI frame): `make formal` fails on both. The simulations ran
`tb_cap_fifo` or `tb_seq_fetch` with the checkers added to their file lists,
or the top-level bench on one directed case; Verilator stops at the first
failing assertion, so only that one is named, except where the table says
the run went on past the first error (`+verilator+error+limit+50`).

Earlier faults, on the first two proofs:

| fault | failing assertion |
|---|---|
| the old channel enable not released on a source change | `a_single_oe` (and `a_break_before_make`, found first) |
| the HK enable driven low on SEL's issue edge, with no break edge | `a_break_before_make` |
| the safe request leaves the HK enable low | `a_stopped_safe` |
| the safe request leaves SYNC low | `a_abort_safe`, `a_stopped_safe` |
| a stop leaves CAL_EN set | `a_stopped_safe` |
| reset leaves SYNC unchanged | `a_reset_safe` |
| `running_o` lags the state by one cycle | `a_running_state` |

Faults for the capture FIFO, fetch and host port proofs and their SVA:

| fault (deliberate test bug) | proof | SVA fired (bench) |
|---|---|---|
| a pair accepted with one free slot (pair limit = single limit) | UNKNOWN, `a_accept_pair` | `a_fifo_accept_pair` (`tb_cap_fifo`) |
| the fine record accepted on its own room, not with its coarse record | FAIL, `a_pair_whole` | `a_fifo_pair_whole` (`tb_cap_fifo`) |
| a dropped pair counts one | UNKNOWN, `a_dropped_count` | `a_fifo_dropped_count` (`tb_cap_fifo`) |
| OVERFLOW not set when a pair is dropped | UNKNOWN, `a_overflow_flag` | `a_fifo_overflow_flag` (`tb_cap_fifo`) |
| a commit accepted with no taken record | FAIL, `a_accept_single` | not run: the bench's reader never commits without a take |
| head valid from the next write pointer (shows the word being written) | FAIL, `a_head_no_conflict` | `a_fifo_head_no_conflict` (`tb_cap_fifo`) |
| acceptance ignores the commit of the same cycle | UNKNOWN, `a_accept_single` | `a_fifo_accept_single` (`tb_cap_fifo`) |
| a push in a CLEAR_FIFO cycle stored | FAIL, `a_cleared_no_store` | `a_fifo_clear_no_store` (`tb_cap_fifo`) |
| a single record accepted into a full FIFO | UNKNOWN, `a_accept_single`, `a_store_free_slot` | `a_fifo_store_free_slot` (`tb_cap_fifo`) |
| the level ignores the commit of the same cycle | FAIL, `a_level_ptrs` | `a_fifo_level_ptrs` (`tb_cap_fifo`) |
| head valid whenever not clearing | FAIL, `a_head_stored` | `a_fifo_head_stored` (`tb_cap_fifo`) |
| a third loop level not detected (stack-full check removed) | FAIL, `a_third_level_error` | `a_loop_third_level_error` (`tb_seq_fetch`) |
| prefetch one word shorter (read only with D, P and flight empty) | FAIL, `a_no_bubble` | `a_fetch_no_bubble` (`tb_seq_fetch`) |
| the restart fetches word 1 instead of word 0 | FAIL, `a_idle_word0`, `a_run_word0` | `a_fetch_idle_word0` (`tb_seq_fetch`) |
| the inner loop end compared one word late (ENDLOOP fetched) | FAIL, `a_fetch_in_inner` | `a_fetch_in_inner` (`tb_seq_fetch`) |
| a program write does not drop the word in flight | PASS: the fetch proof has no RAM conflict property (read data cut free) | `a_fetch_no_conflict_word` (`tb_seq_fetch`) |
| a program write also answered as a host read of the written address | not a property of the fetch proof | `a_host_read_no_conflict_word` (top bench, `corner_host`, run on past the first error) |
| WRITE_WORD not refused while running | UNKNOWN, `a_write_whole` | `a_host_no_write_running` and `a_host_write_whole` (top bench, `busy`, run on past the first error) |
| a WRITE_WORD cut by a CS release stays pending into the next frame | UNKNOWN, `a_ref_pend_write` | `a_host_write_whole` (top bench, `framing`) |
| LOAD_TIME acts on byte 5 | UNKNOWN, `a_time_whole` | `a_host_time_whole` (top bench, `framing`) |
| ABORT acts on any byte of a frame | UNKNOWN, `a_abort_whole` | not run |
| READ_WORD not refused while running | UNKNOWN, `a_read_whole` | `a_host_no_read_running` and `a_host_read_whole` (top bench, `busy`, run on past the first error) |
| a framing error also clears the flags | FAIL, `a_clear_flags_whole` | `a_host_clear_flags_whole` (top bench, `framing`, run on past the first error) |
| no framing error on a CS release mid-byte | FAIL, `a_release_mid_byte` | `a_spi_release_mid_byte` (top bench, `framing`) |
| a CS release mid-byte delivers the partial byte | FAIL, `a_byte_after_eight_bits`, `a_no_byte_after_release` | `a_spi_no_byte_after_release` (top bench, `framing`) |
| a CS release mid-byte is also a frame end | FAIL, `a_release_at_boundary` | `a_spi_release_at_boundary` (and `elver_top_chk`'s `a_cmd_end_exclusive`; top bench, `framing`, run on past the first error) |
| a memory test does not clear the FIFO (clear = CLEAR_FIFO only) | FAIL, `a_flush_clear` (step 1) | `a_fifo_flush`, `a_fifo_clear_empties` (the same fault among the memory test port faults below) |
| a memory test leaves the read and commit pointers (cleared by CLEAR_FIFO only) | FAIL, `a_flush_empties`, `a_ptr_order_read` (step 4) | not run |
| the streamer keeps its taken record across a flush, and a take in a flush cycle holds a record (`elver_host_ctrl` as it was before the flush rule of section 12, Streaming) | UNKNOWN, `a_ref_taken`, `a_rewind_held` (the induction step; the base case at depth 12 cannot reach a STREAM take, step 34). As a BMC of depth 60 on the same copy: FAIL, `a_ref_taken` at step 35 (a take in a memory-test cycle held). With `a_ref_taken` left out of the copy: FAIL, `a_rewind_held` at step 35 (that record rewound at the frame's end); with takes in memory-test cycles also assumed away, FAIL, `a_rewind_held` at step 36 (a memory test while the frame holds its first record, then the frame ends); with frame ends also assumed away (depth 120, 5 min), FAIL, `a_commit_held` at step 114 (a memory test in step 85, and the host reading on commits the removed record at the next record's first byte) | not run (`elver_top_chk`'s `a_commit_taken` is the nearest) |

Faults for the memory test port checks, each on its own copy of the tree,
run on a system-top simulation outside `make test` (no bench of the suite
drives a memory test through the core): a program that fills the FIFO, a
BIST of the program memory alone with a RUN sent during it, BISTs of both
memories with a RUN byte in the last test cycle and in each of the four
cycles after it, a RUN accepted in the cycle of a BIST start, and a BIST
start while a program runs. On the unchanged tree
that simulation passes with every checker bound. Named with
`+verilator+error+limit+20`:

| fault (deliberate test bug) | SVA fired |
|---|---|
| the FIFO not cleared under memory test (clear = CLEAR_FIFO only) | `a_fifo_flush`, `a_fifo_clear_empties` |
| `flush` follows CLEAR_FIFO only | `a_fifo_flush` |
| the wrapper's test-mode read address taken from the functional port | `a_ram_port_select` |
| the BIST reads the address it writes (read address not inverted on a write) | `a_ram_test_no_conflict` |
| `seq_busy_o` without the accepted RUN | `a_seq_busy` |
| RUN allowed in the second cycle after memory test | `a_mem_test_refuses_run` |
| the FIFO's memory test from the capture memory's test mode alone | `a_mem_test_owners` |
| the BIST's busy input tied to `running_o` (RUN in the start cycle) | `a_sys_test_mode_after_busy`, `a_sys_cap_test_mode_after_busy`, `a_sys_no_busy_in_test` |
| the BIST's busy input tied low (start while running) | the same three |

Faults for the APB decoder checker, on `tb_apb_dec` with the bench's own
checks disabled (every one also fails the bench with the checker unbound):
owner kept after completion, region PSEL not gated by PSEL, REGION_PRESENT_P
ignored, PSLVERR from the decoder only, PRDATA or PREADY not gated by the
owner, the decoder's PREADY one cycle late, PADDR[0] changed, owner not
reset, PREADY never passed from a slave, every region 0..3 hit. They fired
`a_apb_dec_response_owner`, `a_apb_dec_psel_route`, `a_apb_dec_psel_onehot`,
`a_apb_dec_shared`, `a_apb_dec_void_completes`, `a_apb_dec_no_hang` and
`a_apb_dec_reset_values`. `m_apb_dec_setup_then_access` fired on a bench
master that stopped in a setup phase.

Faults for the drain engine and arbiter proofs (applied to a copy of `rtl/`
and `formal/`):

| fault (deliberate test bug) | proof |
|---|---|
| a resumed burst gets INCR16 (`next_beat_q >= '0`) | FAIL, `a_incr16_aligned` |
| the first response cycle does not cancel the address phase | FAIL, `a_cancel_in_second_cycle` |
| HLOCK stays high after the last address phase | FAIL, `a_lock_with_request` |
| RETRY re-sends from the beat after the retried one | UNKNOWN, `a_inv_retry` |
| a voided transaction commits | UNKNOWN, `a_wr_by_commit`, `a_written_by_commit` |
| RING_WR advanced by a voided completion | UNKNOWN, `a_wr_by_commit`, `a_written_by_commit` |
| a rewind leaves SEQ where it is | UNKNOWN, `a_rewind_seq` |
| `abort_o` on any byte of a refused frame | UNKNOWN, `a_abort_only_cmd_byte` |
| JTAG granted in a tie as well | FAIL, `a_core_refused` |

The new concurrent SVA of the drain engine, with the same kind of faults on a
copy, in `tb_drain` run with `+no_ref` (the bench's reference off, so that
only the bound checkers judge) and an error limit of 5:

| fault (deliberate test bug) | SVA fired |
|---|---|
| RETRY re-sends from the beat after the retried one | `a_retry_resent` |
| a voided transaction commits | `a_commit_after_okay` |
| a rewind leaves SEQ where it is | `a_rewind_records` |
| the last address phase detected one beat early | `a_burst_locked_to_end`, `a_lock_to_last` |
| HBUSREQ low after a RETRY | `a_lock_with_request`, `a_request_after_retry`, `a_request_falls` |
| the first response cycle does not cancel the address phase | `a_cancel_on_response` (not the new `a_cancel_holds`) |

`a_seq_in_kb` fires in the fault demo D10 (`tests/mutants/README.md`).
Not yet seen firing on a planted fault: `a_hold_in_wait`, `a_cancel_holds`,
`a_lock_before_nonseq`, `a_wr_by_commit`, `a_rewind_after_error`, and the
arbiter checker's `a_arb_*` (in `tb_jtag_arb` the bench compares the same
outputs in the middle of the cycle and stops first, as it did on an
ABORT-on-any-byte fault).

New concurrent SVA not yet seen firing on a planted fault:
`m_apb_dec_access_stable`, `m_apb_dec_access_held` (requester rules);
`a_fifo_ptr_order_read`, `a_fifo_ptr_order_write`, `a_fifo_level_max` (the
faults planted for them trip another assertion first, or need a reader that
breaks the read rules, which the benches do not drive), `a_fetch_run_word0` (the restart fault trips `a_fetch_idle_word0`
first), `a_fetch_in_outer`, `a_host_no_access_at_run`,
`a_host_no_write_and_read`, `a_host_run_quiet`, `a_host_run_whole`,
`a_host_abort_whole`, `a_host_clear_fifo_whole`, `a_spi_byte_after_eight_bits`
(the partial-byte fault trips `a_spi_no_byte_after_release` first),
`a_host_flush_no_rewind` (seen firing only with a stimulus not in the tree: a
STREAM frame cut inside a record during a forced memory test, on the host
controller before its flush mend; `a_host_flush_no_commit` fires in demo
D14). The
ABORT-on-any-byte fault was run on the proof only (UNKNOWN, `a_abort_whole`):
no directed case sends the ABORT code as a payload byte.

Faults for the HK monitor proof and the external stop request (each on its
own copy of the tree):

| fault (deliberate test bug) | proof | SVA fired | bench |
|---|---|---|---|
| HK monitor onset one sample early (`run_q >= persist_i` read as `run_q + 1'b1 >= persist_i`) | FAIL, `a_onset_after_run`, `a_alarm_after_run` (UNKNOWN at depth 6, hence depth 8) | `a_onset_after_run`, `a_alarm_after_run` | `tb_hkmon`: `alarm_o`, `irq_o`, `stop_o` |
| HK monitor violation counter wraps (saturation test removed) | UNKNOWN, `a_count_saturates` (the base case cannot reach 0xFFFF) | `a_count_saturates` | `tb_hkmon`: VCOUNT reads |
| HK monitor W1C wins over a set in the same cycle | PASS (not a property of the proof) | `a_alarm_set_wins` | `tb_hkmon`: `alarm_o`, `irq_o` |
| HK monitor `stop_o` from ACTIVE instead of the onset | not a property of the proof | `a_stop_onset`, `a_stop_after_record`, `a_stop_one_cycle` | `tb_hkmon`: `stop_o` |
| the external stop request does not reach the safe-state request (`kill_stop = abort_stop`) | FAIL, `a_ext_stop_safe`, `a_stopped_safe` | `a_ext_stop_safe`, `a_ext_stop_safe_held` (seen firing only with a stimulus not in the tree) | the system bench drives it; not run on this fault |
| the external stop request leaves state ABORTED | FAIL, `a_ext_stop_safe` | `a_ext_stop_state` (seen firing only with a stimulus not in the tree) | the system bench drives it; not run on this fault |
| the external stop request acts while not running | FAIL, `a_ext_stop_idle` | `a_ext_stop_idle_no_effect`, `a_stopped_only_by_request` (seen firing only with a stimulus not in the tree) | the system bench drives it; not run on this fault |
