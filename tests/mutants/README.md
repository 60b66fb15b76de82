# Mutants and fault demos

Deliberate test bugs, kept apart from the product: every fault here is a
one-line change that `run_mutants.py` writes into its own copy of the tree
under `build/mutants/<id>/`; the tree itself is never changed.

| file | content |
|---|---|
| `mutants.tsv` | the 30 mutants: id, file and line, control or data, the test that must catch it, old and new text, note; its header records the draw (commit, seed, command) and every skipped draw with the reason |
| `demos.tsv` | the fault demos: a fault, a test, the message that must appear and the simulator's error limit |
| `run_mutants.py` | applies each fault to a copy and runs its test there |
| `../cases/mut_*.case` | directed cases written for mutants that survived the existing tests |
| `R*.eqy`, `R*.sby` | equivalence proofs of relational-operator mutants of the drain engine's AHB master (below) |

`make mutants` runs `python3 tests/mutants/run_mutants.py` (`--jobs N`,
default the number of cores; `--only ID ...`). It

1. checks the tables: 30 mutants, at least 15 of them control, at most two
   waived, and each old text still the whole of its line (else it fails:
   the table must follow any RTL change);
2. copies the tree (without `build/` and `.git`) once unmodified and once per
   fault, with the fault applied;
3. runs every test the tables name on the unmodified copy; each must pass;
4. runs each fault's test on its copy. A mutant counts as killed only when
   the test fails; a demo passes only when the test fails and prints the
   demo's message. A build error, a missing file or a wall-clock time-out
   is no kill (the benches' cycle watchdogs are). A demo whose `errors` is
   above 1 runs its simulator with `+verilator+error+limit+N`, so that N
   failed assertions are reported before it stops (see the demos below).

It prints one line per fault (`KILLED`, `SURVIVED`, `MISSED` for a demo that
failed without its message, `ERROR`), the waived mutants with their reason,
and a summary, and exits non-zero unless every run fault is as required.

The tests run through the copy's own `tests/run_tests.py` (its `build()`,
`run_list()` and `build_and_run_unit()`), so a bench is built and a case is
run as in `make test`, a single directed case with the same seed; a random
seed list runs its programs in one simulator process. The top-level bench of
each copy is built at `-O0` with one make job instead of `-O2`: with many
copies building at once, compile time dominates and the cases run in under
a second each.

Last run (`make mutants` in `.ci/run`, 8 cores, clean clone: 1,182 s wall):
baseline passed; 29 mutants killed, M02 waived; all fourteen demos fired
with their messages; exit status 0.

## Mutants

The lines were drawn once with `shuf` on a fixed seed (command in the header
of `mutants.tsv`); each fault was chosen on its drawn line before any test was
run on it. Each mutant was then run against every directed case and, where
its unit has one, its unit bench; the table names one test that kills it.

- M20 (`last_sample_q` with its least significant bit stuck at 1) survived
  every directed case (the execute stage has no unit bench): no CMPW bound
  sat at the sample value.
  `mut_cmpw_lsb` reseeds the bench's ADC so that the sample value is known,
  puts windows at v, v+1 and v-1, and checks that the stream still carries
  that value, so that the case fails, rather than goes blind, if the bench's
  stimulus changes.
- M02 (reset value of the host controller's received-byte index) is waived
  as equivalent: the index is reloaded by `frame_start` before any byte of a
  frame is counted, and the SPI slave always reports `frame_start` first,
  also after a reset inside a frame. No eqy proof was attempted: the
  equivalence rests on the order in which the SPI slave reports a frame,
  not on the host controller's logic alone.

## Relational-operator mutants of the drain engine's AHB master

Every relational operator of `rtl/drain/elver_drain_ahb.sv` (eleven, in
`assign` and `if` conditions) was changed to each of its neighbours (`==` to
`!=`, `<=`, `>=`; `!=` to `==`, `<`, `>`), one at a time, each on its own
copy of the tree, and `tb_drain` was run on each: 30 mutants, R01 to R30 in
line order. These are not drawn mutants and are not in `mutants.tsv`. 21 are
killed by `tb_drain` (its reference comparison or a bound checker). The nine
survivors are all equivalent, each proved: seven are the same function for
every input (the 2-bit HRESP, the 4-bit beat and the 2-bit state encodings
give the changed comparison the old one's value everywhere), proved with
eqy; two differ only in states the master never reaches, proved by
k-induction inside the AHB master proof's harness. The relational-operator
mutant that had survived `tb_drain` in an earlier trial without being
identified is one of these nine (the trial did not record which); no test
can kill any of them. The survivors were run again on the final `tb_drain`
(with the resets in operation and the new checkers) and survive it too.

| id | line | old | new | status | proof |
|---|---|---|---|---|---|
| R03 | 87 | `(hresp_i != HRESP_OKAY)` | `(hresp_i > HRESP_OKAY)` | equivalent (OKAY is 0) | `R03.eqy` |
| R06 | 88 | `(hresp_i == HRESP_RETRY)` | `(hresp_i >= HRESP_RETRY)` | equivalent (RETRY or SPLIT, as the OR with SPLIT already was) | `R06.eqy` |
| R09 | 88 | `(hresp_i == HRESP_SPLIT)` | `(hresp_i >= HRESP_SPLIT)` | equivalent (SPLIT is the largest code) | `R09.eqy` |
| R14 | 90 | `(hresp_i == HRESP_OKAY)` | `(hresp_i <= HRESP_OKAY)` | equivalent (OKAY is 0) | `R14.eqy` |
| R18 | 91 | `addr_beat_q == last_beat_q` | `addr_beat_q >= last_beat_q` | equivalent: an address phase's beat never passes the transaction's last beat | `R18.sby` |
| R20 | 162 | `(next_beat_q == '0)` | `(next_beat_q <= '0)` | equivalent (unsigned) | `R20.eqy` |
| R24 | 266 | `(data_beat_q == last_beat_q)` | `(data_beat_q >= last_beat_q)` | equivalent: a data phase's beat never passes the last beat | `R24.sby` |
| R27 | 266 | `(state_q != B_IDLE)` | `(state_q > B_IDLE)` | equivalent (IDLE is 0) | `R27.eqy` |
| R30 | 267 | `(state_q != B_IDLE)` | `(state_q > B_IDLE)` | equivalent (IDLE is 0) | `R30.eqy` |

Killed: R01, R02 (87); R04, R05, R07, R08 (88); R10, R11, R12 (89); R13,
R15 (90); R16, R17 (91); R19, R21 (162); R22, R23, R25, R26 (266); R28, R29
(267).

The proofs run from the repository root (an `.eqy` file in about two
minutes, an `.sby` file in seconds):

    eqy -f -d build/eqy/R03 tests/mutants/R03.eqy
    sby -f -d build/eqy/R18 tests/mutants/R18.sby

No copy of the RTL is kept: each file writes the mutant into its work folder
under `build/` with `sed`, and stops with an error unless the line still
reads as in the table and the copy differs from `elver_drain_ahb.sv` in that
one line (for the `.sby` files also in the module name). An `.eqy` file
proves `elver_drain_top` with the mutant (the gate) equivalent to the
unchanged one (the gold) in one partition, every matched register a cut
point, with `sat` at depth 1: the next-state and output functions are equal
for any state, so no reachability argument is needed. A `.sby` file proves
the mutant module and `elver_drain_ahb` in lockstep inside the AHB master
proof's harness (`formal/elver_drain_ahb_mut_fv.sv` instantiates
`elver_drain_ahb_fv` with its free slave, its assumptions and its invariants,
among them that the beats of an address or data phase never pass the last
beat): every output and every register equal, by k-induction at depth 6.
Changing R18's `>=` to `<=` (not equivalent) fails the same harness at step
3, as a check that the miter sees a difference. The two `.sby` proofs hold under
that harness's assumptions: transactions as the control unit starts them and
a slave that keeps the two-cycle response rule. A slave that breaks it (a
non-OKAY response with HREADY high at once, drain engine specification,
section 7) is outside them; `tb_drain` drives that case and R18 and R24
survive it, but it is not proved.

## Fault demos

`demos.tsv` plants a fault for the behavioral ADC's two checks (bus
contention, capture while nothing drives the bus), for each concurrent
SVA counterpart of the formal properties listed in `formal/README.md`
(D03 to D09), for four drain engine checks of `tb_drain` that had not
been seen firing (D10 to D13), and for the host streamer's flush rule of the
host controller's checker (D14, the specification's section 12,
"Streaming"). `m_setup_then_access` and `m_access_ends`
are rules of the APB requester; at the drain engine's register port in the
system top that is the system APB decoder (`elver_apb_dec`), so D11 and D12
are faults of the decoder, run on `tb_sys:drain_b2b`. D10's SEQ at a 1 KB
boundary is necessarily on a 64-byte boundary too, so `a_seq_in_slot` fails
with it; for a unit bench whose demo has an error limit above 1,
`run_mutants.py` runs the built bench a second time with
`+verilator+error+limit+N` (as for the top-level cases) and judges that
run.

| demo | check | fault | message printed |
|---|---|---|---|
| D01 | ADC bus contention | a channel SEL drives its own and the next channel's enable low | `ADC: bus contention at ..., 2 enables low`, before the pin mismatch; then `a_single_oe` stops the simulator |
| D02 | ADC capture while undriven | the HK enable never goes low | `ADC: capture edge at ... with no source driving the bus`, after the mismatch on `adc_oeb_hk_no` |
| D03 | `a_single_oe` | CH0's enable low with every channel source | `more than one ADC output enable low`, with `a_oe_ch_is_source` on the same edge (error limit 2) |
| D04 | `a_break_before_make` | the HK enable falls on SEL's issue edge | `OE fell while another OE was low`, after the mismatch on `adc_oeb_hk_no` |
| D05 | `a_safe_after_reset` | reset drives SYNC low | fires in the bench's own reset, where no pin is compared |
| D06 | `a_safe_after_abort` | ABORT leaves the enables as they are | `pins not in the safe state on the edge after ABORT while running`, after `a_safe_when_stopped` on the same edge (error limit 2) |
| D07 | `a_abort_state` | ABORT ends in state DONE | fires; no pin differs |
| D08 | `a_safe_when_stopped` | a stop leaves CAL_EN set | `pins not in the safe state while the sequencer is stopped`, after the mismatch on `dac_cal_en_o` |
| D09 | `a_running_pin` | reset leaves the state RUNNING | fires |
| D10 | `a_seq_in_kb` | a burst's last address phase is not detected (`addr_last` only for singles): after beat 15 the burst goes on with a SEQ to beat 0 of the slot at 0x0002_0000 | `burst crosses a 1 KB boundary`, with `a_seq_in_slot` and `a_seq_follows` on the same edge (error limit 3) |
| D11 | `m_setup_then_access` | the system APB decoder drives the regions' PENABLE low (`tb_sys:drain_b2b`) | `setup phase not followed by an access phase` |
| D12 | `m_access_ends` | the system APB decoder drives the regions' PENABLE high whenever PSEL is low, so after every access (`tb_sys:drain_b2b`) | `PENABLE still high after a completed access phase` |
| D13 | APB `a_reset_values` | the register block's PREADY resets to 1 | `APB outputs not zero after reset`, in the bench's first reset |
| D14 | `a_host_flush_no_commit` | the host streamer keeps its taken record across a flush (the flush term out of its clear) | `stream commit with no record taken since the last flush`, at the next record of a STREAM frame that a memory test cut in `tb_sys:hooks_mem_test`, with `elver_top_chk`'s `a_commit_taken` on the same edge (error limit 2) |

The faults of D02, D03, D04, D06 and D08 show first at the pins. The bench
compares every pin with the model in the middle of the cycle after the edge
that moved it, while a bound assertion samples the pins at the next clock
edge and the ADC's capture check runs at the capture edge. After a case's
first failure the bench therefore keeps the design and the model running
for CONV_CYCLES + 2 edges with the stimulus held before it ends the case
(the verdict stays the first failure's); an assertion that fails in that
time stops the simulator inside the case, which the runner reports as the
failed case.

Verilator stops at the first failed assertion, and it evaluates the
assertions of one edge in an order of its own scheduling, not the order of
the source. D06's fault also fails `a_safe_when_stopped` on the same edge
(any pin left unsafe by an ABORT that reaches ABORTED does), and with the
default limit of 1 only that message appeared; D03's fault also fails
`a_oe_ch_is_source`. These two demos run with an error limit of 2, so that
the message under demo appears whatever the order. The faults themselves
are unchanged.
