# elver-seq

A small programmable test sequencer in synthesizable SystemVerilog. A host
loads a program of up to 64 words of 24 bits over an SPI slave port (mode 0,
SCK up to clk/4) and starts it; the sequencer then drives an instrument analog
front end with cycle-exact timing: eight science ADC channels and one
housekeeping input sharing a 14-bit bus through active-low output enables,
the HK_SEL mux, the ADC sample clock, a SYNC-framed calibration DAC with
CAL_EN, and a 32-bit coarse / 16-bit fine time base. Samples and time stamps
go into a 64-record capture FIFO that the host streams back over SPI.

One clock, 49.152 MHz; technology IHP SG13G2. The specification is
`doc/spec.rst`; each companion block has its own page in `doc/`.

**Release 1.0 of the sequencer** (`elver_top`; READ_ID answers version
1.0): every feature of the specification is built, the verification closure
targets pass (`make coverage`, `make formal`, `make mutants`) and the layout
closes (`make pnr`). The figures below say which make target measured each.

**Companion blocks of the next release**, each its own units, file list,
page, flat-port top for use alone and tests, and all of them attached in the
system top `elver_sys_top`: the AHB burst drain engine, the JTAG front end
with the command-port arbiter (and its cross-transport ABORT), the
housekeeping limit monitor, the external time-sync input and the March
memory BIST (with a JTAG MBIST instruction). They attach through the core's
command port, capture read port, an APB address decoder and four core hooks
(specification, section 17: push observation, external stop request,
time-load port, memory test port); `elver_top` ties every hook off and keeps
the ports and cycle behaviour of release 1.0.

## Repository

| path | content |
|---|---|
| `doc/spec.rst` | specification of the sequencer: pins, parameters, instruction set and timing, loops, errors, host commands, records, FIFO rates, latency budgets, integration, implementation, test plan, companion hooks (section 17) |
| `doc/drain.rst` | AHB burst drain engine: pins, APB registers, records in memory, ring, commit and rewind rules, burst timing, throughput |
| `doc/jtag.rst` | JTAG front end (TAP, instructions, CMD frames, MBIST instruction, timing) and the command-port arbiter shared with SPI |
| `doc/hkmon.rst` | housekeeping limit monitor: limits, persistence, hysteresis, sticky alarms, counters, peak hold, alarm pin, interrupt, stop request, APB registers |
| `doc/tsync.rst` | external time-sync input: filter, one-shot and continuous modes, window, missed pulses, drift, desync, APB registers |
| `doc/mbist.rst` | March C- memory BIST: backgrounds, retention pause, operation schedule, results, refusals, APB registers, JTAG start |
| `doc/system.rst` | system top `elver_sys_top`: block diagram, ports, command port, APB address map, core hooks, synthesis |
| `rtl/` | the sequencer's units (`elver_*.sv`, one module or interface per file), `elver_core` (every unit but the SPI slave), `elver_top`, file list `elver.f` |
| `rtl/drain/`, `rtl/jtag/`, `rtl/hkmon/`, `rtl/tsync/`, `rtl/mbist/`, `rtl/sys/` | the companion blocks, each with its file list and flat-port top (`elver_drain_top`, `elver_jtag_top`, `elver_hkmon_top`, `elver_tsync_top`, `elver_mbist_top`), and the system top with its APB decoder (`sys.f`) |
| `rtl/checkers/` | bound SVA checker modules and their `bind`s, one file list per block (`checkers.f` for the sequencer with the test-plan cover points, `drain_checkers.f`, `jtag_checkers.f`, `hkmon_checkers.f`, `tsync_checkers.f`, `mbist_checkers.f`, `sys_checkers.f`); never synthesized |
| `rtl/lint/` | Verilator lint waivers (each with its reason), Yosys elaboration checks |
| `tests/model/` | C reference model (DPI-C; parameters at initialisation; SPI-pin and command-port entries; the core hooks) and its stand-alone self-test |
| `tests/tb/` | the bench package (SPI host, model comparison), the top-level bench `tb_top` and the one system-top bench `tb_sys` with its scenario groups, behavioral ADC and DAC |
| `tests/unit/` | unit benches, each with its own reference written from its page |
| `tests/cases/` | directed test cases (inputs written by the project) |
| `tests/gen/` | random program generator on fixed named seeds |
| `tests/coverage/` | coverage script and its exclusions |
| `tests/mutants/` | the mutant and fault-demo tables (deliberate test bugs), their script, and the equivalence proofs of the drain engine's relational mutants |
| `tests/gls/` | gate-level benches (`tb_gls` for `elver_top`, `tb_gls_bist` for the BIST on `elver_sys_top`) and the C driver that writes `tb_gls`'s expected pin trace |
| `tests/sigrok_dac.sh` | decodes the DAC pins of a VCD with sigrok-cli's SPI decoder |
| `tests/run_tests.py` | test runner |
| `formal/` | SymbiYosys proofs with cover runs (`formal/README.md`) |
| `flow/` | OpenROAD flow settings: shared (`common.mk`), for blocks with the SRAM macros (`macros.mk`) and without (`logic.mk`), one file per top in `flow/blocks/`; SDC, PDN, macro placement and report scripts |
| `.ci/run` | CI entry point |

## Build and test

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys,
Python 3, gcc, sigrok-cli (Debian package), and for the release targets the
OpenROAD flow with the IHP SG13G2 platform in `$FLOW_HOME` / `$PDK_ROOT` and
Icarus Verilog (`make gls`).

The test command (what CI runs, through `.ci/run`, which first installs the
Debian packages it needs and prints each target's time):

    make lint test elab coverage formal mutants

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` lint with the waiver files and slang `-Werror` with the checkers, of `elver_top`, each companion top and `elver_sys_top`; Verible format check of every `.sv` |
| `make test` | builds the top-level bench at the default parameters and at two other parameter sets, the system-top bench once, and every unit bench; runs the model self-test, every unit bench, every system-top scenario (`tb_sys:NAME`, each its own process), every directed case, the sigrok DAC decode and 2,000 random programs at the defaults, then at each other set the directed cases that apply and 500 random programs; ends with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of every top; fails on a latch, combinational loop, undriven or multiply driven net or an asynchronous reset |
| `make coverage` | builds the top-level bench, the system-top bench and every unit bench with Verilator line and user coverage, runs every directed case, the first 100 random programs of each named seed, every system-top scenario and every unit bench, merges the data with `verilator_coverage`, prints lines and branches per RTL file and the hits of every test-plan cover point; fails below 90% of lines or branches, on an RTL file that no bench reaches, on a cover point never hit or on a failing run |
| `make formal` | every `formal/*.sby` (k-induction proofs and their cover runs); one line per file, fails on anything but a full pass |
| `make mutants` | 30 one-line RTL faults on lines drawn with `shuf` and the fault demos, each applied to its own copy of the tree under `build/mutants/`; each fault's named test must fail on its copy, a demo's with its check's message (`tests/mutants/README.md`) |
| `make drain-rate` | drain engine throughput from `tb_drain` (drain engine page, section 9) |
| `make jtag-latency` | RUN and ABORT over JTAG at the system top and the streaming rate at TCK = clk/8, from the system bench (JTAG page, section 10) |
| `make synth [BLOCK=top]` | OpenROAD flow to floorplan on IHP SG13G2 and a report of cells, area and worst paths; `BLOCK` is `elver_top` (default) or any top of `flow/blocks/` (outside CI) |
| `make pnr [BLOCK=top]` | OpenROAD flow through detailed routing; passes with every net routed, no router DRC violation, a maximum and a minimum delay on every port and no negative setup or hold slack at the slow and fast corners; for `elver_top` it then runs `make gls` on the routed netlist (outside CI, before a release) |
| `make gls` | gate-level test from X of `elver_top`'s synthesized (`1_2_yosys.v`) or routed (`GLS_NETLIST=6_final.v`) netlist in Icarus with the PDK's cell and SRAM models, then `make gls-bist` (outside CI) |
| `make gls-bist` | the memory BIST over APB on every memory and background, on the RTL and then on `elver_sys_top`'s synthesized netlist (from `make synth BLOCK=elver_sys_top`) with the PDK's SRAM models, padding bits included (outside CI) |

All output goes under `build/`; the flow runs in `FLOW_ROOT/BLOCK` (default
`/tmp/elver_flow/BLOCK`).

## Release 1.0: measured figures

Sequencer (`elver_top`), each figure with the target that measured it; the
targets are the specification's.

| figure | measured | target | make target |
|---|---|---|---|
| RUN to first pin action, first instruction SEL to a channel (OE falls after break-before-make) | 5 cycles, 91.6 ns after the last SCK rise | at most 6 cycles, 122 ns | `make test` (test `latency`) |
| RUN to first pin action, first instruction SEL HK, DACW, CAL on, WAIT (`running_o`), SAMPLE (no source yet: `error_o`) | 4 cycles | at most 6 cycles | `make test` (`latency`) |
| trig_i rise to first action under WAIT_TRIG (SAMPLE, CAL, DACW next) | 3 cycles | at most 4 | `make test` (`latency`) |
| trig_i rise to first action, SEL next | 4 cycles | at most 4 | `make test` (`latency`) |
| ABORT to the safe state | 1 edge after the byte is complete (4 after the last SCK rise) | within 2 | `make test` (`latency`) |
| reset in operation to the safe state | 1 edge | within 2 | `make test` (`latency`) |
| readback at SCK = 12.288 MHz | 307,200 records/s, no overflow | 307,200 records/s | `make test` (`latency`) |
| jitter | every pin event on the cycle the model predicts | zero | `make test` |
| random programs matching the model on every cycle, defaults | 2,000 of 2,000 (seeds alpha to delta) | 98% | `make test` |
| random programs at set A (CONV_CYCLES 8, DAC_FRAME_LEN 20, DAC_DIV 4) and set B (DAC_FRAME_LEN 12, FINE_DIV 5) | 500 of 500 each (seeds echo, foxtrot) | 98% | `make test` |
| directed cases | 53 of 53 at the defaults; 47 of 47 at set A, 38 of 38 at set B (the others are written for the default timing: `EXCLUDED_AT_SETS` in `tests/run_tests.py`) | all | `make test` |
| line coverage, every RTL file | 1,722 of 1,735 (99.3%) over every file of `rtl/**/*.f`, companion blocks included; every file at 100% but `elver_mbist_ctrl.sv` (209 of 222, 94.1%) | 90% | `make coverage` |
| branch coverage, every RTL file | 794 of 807 (98.4%), one exclusion with its reason (`tests/coverage/exclusions.txt`); every file at 100% but `elver_mbist_ctrl.sv` (87 of 99, 87.9%) and `elver_drain_ctrl.sv` (46 of 47) | 90% | `make coverage` |
| test-plan cover points | 142 of 142 hit: the sequencer's 95 (specification, section 16) and those of the HK monitor, time sync and BIST checkers | all | `make coverage` |
| formal | 22 of 22 `.sby` pass: eleven k-induction proofs (single OE and break-before-make; reset, ABORT and the external stop request to the safe state; capture FIFO; fetch loop stack and no fetch bubble; host port; HK monitor persistence; time sync load; BIST test ports; drain AHB master; drain control; command-port arbiter) and their eleven cover runs | all | `make formal` |
| mutants | 29 of 30 killed, one waived with its reason; 14 of 14 fault demos fire their check | survivors: a test, a proof or at most two waivers | `make mutants` |
| cells | 7,309: 7,306 standard cells (793 flops, 903 hold buffers, 6 antenna cells) and 3 SRAM macros; 12,276 fill and decap cells besides | -- | `make pnr` |
| cell area | 237,830 um2 (131,389 um2 of it macros), 59.8% of the 1120 x 360 um core (397,902 um2 of rows); die 1160 x 400 um | -- | `make pnr` |
| setup WNS, slow / fast corner, 20.345 ns; on every port an input or output delay of 20% of the period (4.069 ns) maximum and 0 ns minimum | +7.086 ns / +13.802 ns | >= 0 | `make pnr` |
| hold WNS, slow / fast corner | +0.527 ns / +0.215 ns | >= 0 | `make pnr` |
| port hold WNS, slow / fast corner, 0 ns minimum delay: from every input but `rst_ni`; from `rst_ni` (its reset gates); to every output | +1.094 / +0.448 ns; +1.576 / +0.609 ns; +1.145 / +0.500 ns | >= 0 | `make pnr` |
| no-bubble fetch path, program RAM read data to its read address, slow corner | arrival 11.867 ns, required 21.088 ns, slack +9.221 ns | >= 0 | `make pnr` |
| router DRC violations / unrouted nets / ports without a maximum and a minimum delay | 0 / 0 / 0 | 0 | `make pnr` |
| gate-level test from X, routed netlist | 8,251 cycles, every pin known and equal to the C model on every cycle after the first reset edge | pass | `make gls` (run by `make pnr`) |

The sample rates that cannot overflow are tabulated with their arithmetic in
the specification, section 8 (sustainable rates). The memories are IHP
SG13G2 two-port SRAM macros in the implementation (specification, section
15); the RTL simulations use the wrapper's behavioral array, which returns an
unknown word on a read of the address written on the same edge, and a bound
checker flags any use of such a word in every simulation.

The layout figures, here and in the specification (section 15), are all
from one run: `make pnr` on `elver_top` with the companion hooks tied off, at
the tree "Shared SDC: minimum delay of 0 ns on every input and output" (the
host streamer's flush mend included), 19 December 2026, `NUM_CORES=6` on an
8-core machine that ran `make synth BLOCK=elver_sys_top` beside it. It
passed: the report's PASS, `make gls` on the routed netlist (8,251 cycles,
every pin known and equal to the model), then `make gls-bist` on the system
top's synthesized netlist of the same tree (12 tests, 11,886 cycles, pass),
in 39 min 50 s wall time for the whole of `make pnr`. The flop and antenna
cell counts, the port hold figure of the inputs without `rst_ni` and the
check for a minimum delay on every port are from `flow/report.tcl` as it now
stands, run again on that run's routed design; every line that both versions
of the report print gave the same figure. The landed tree differs from the
laid-out one in an RTL comment (the capture read interface), in the
checkers, proofs, tests and documents, and in no logic.

What was not run: `make pnr` on any top but `elver_top` (the flow builds
every top of `flow/blocks/`; the companion tops and `elver_sys_top` were
synthesized only; `elver_sys_top` was synthesized again on the tree of the
layout, the companion tops' figures in `doc/` are from earlier trees, before
the minimum port delays, which do not change setup); a second
layout (the run closed at the first attempt); gate-level simulation with
timing (`make gls` is zero-delay, `-gno-specify`) and of more than one case
per top; KLayout DRC and LVS sign-off decks (only the router's DRC check);
coverage at parameters other than the defaults.

## Companion blocks

| figure | measured | make target |
|---|---|---|
| drain engine, back-to-back SAMPLE records (one per 17 cycles), 0 wait states | 2,891,302 records/s, no FIFO overflow, peak FIFO level 9, burst latency 26 cycles | `make drain-rate` |
| the same, 4 wait states per beat, grant within 4 cycles | 2,891,302 records/s, no FIFO overflow, peak FIFO level 13, burst latency 90 cycles (bound 91) | `make drain-rate` |
| RUN over JTAG to the first pin action, after the TCK rise of the RUN byte's bit 7 | 4 edges (5 with a SEL to a channel first) | `make jtag-latency` |
| ABORT over JTAG to the safe state | 4 edges after the TCK rise of bit 7 | `make jtag-latency` |
| streaming over JTAG at TCK = clk/8 | 320 cycles a record, 153,600 records/s | `make jtag-latency` |
| cross-transport ABORT (a refused frame's ABORT command byte) to the safe state, state STOPPED | on the edge after its byte cycle, as an ABORT on the owning transport | `make test` (`tb_sys:xabort_*`) |
| HK monitor: record push to the alarm pin / to the stop request / to the safe state | edge p+1 / cycle p+1 / edge p+2 | `make test` (`tb_hkmon`, `tb_sys:hkmon_*`) |
| time sync: `sync_i` change to the time base load, filter of N cycles | N + 3 edges (66,887 loads, N from 1 to 65,535) | `make test` (`tb_tsync`) |
| memory BIST: full run, both memories, three backgrounds, no pause | 1,922 cycles (39.1 us); one background 642 | `make test` (`tb_mbist`) |
| memory BIST on the synthesized netlist of `elver_sys_top` with the PDK's SRAM models, from X | 12 tests (each memory alone and both, every background alone and all three), pass, every watched output known | `make gls-bist` |
| system top after synthesis: cells, area, worst setup slack (slow corner) | 28,702 cells, 524,210 um2 (131,389 um2 macros), +9.289 ns, the sequencer's no-bubble fetch path (the tree of the `elver_top` layout above) | `make synth BLOCK=elver_sys_top` |
| each companion top after synthesis | drain 6,741 cells, +10.972 ns; HK monitor 7,104, +12.353 ns; time sync 5,252, +8.942 ns; BIST 2,397, +13.373 ns; JTAG 437, +14.868 ns (system page, section 7) | `make synth BLOCK=<top>` |

Every companion block's unit bench (`tests/unit/README.md`) and every
system-top scenario of `tb_sys` (`tests/tb/README.md`: drain, JTAG,
cross-transport ABORT, core hooks, HK monitor, time sync, memory BIST,
memory test flush, all against the C model on every cycle) run in
`make test`.

## CI time

| run | lint | test | elab | coverage | formal | mutants | total | target |
|---|---|---|---|---|---|---|---|---|
| `.ci/run`, 8 cores, clean clone, empty HOME | 7 s | 618 s | 4 s | 525 s | 71 s | 1,182 s | 40 min 8 s | 30 min |
| `taskset -c 0,1 .ci/run`, 2 cores, clean clone, an earlier tree | 7 s | 1,127 s | 4 s | 1,088 s | 98 s | not measured | over 38 min 44 s before `make mutants` | under 1 hour |

The eight-core run is of the landed tree but for this README's CI figures
and a later bench change with no new check (the system bench's drain and
flush groups share one task for the streamed records; after it the 34
`tb_sys` scenarios were built and run again and passed). The run passed: 109 tests passed, 0 failed; every coverage and formal figure
above; 29 mutants killed, M02 waived, 14 of 14 demos, with nothing else
running on the machine but two Verilator conversions of under a minute; a
run of the same tree but for the README just before it, which shared the
machine with other builds for its first seven minutes, took 40 min 45 s.
An earlier eight-core run, of the tree before the memory test flush
scenarios and demo D14, took 25 min 24 s (lint 8 s, test 339 s, coverage
363 s, formal 85 s, mutants 726 s); this run misses the 30 minutes (known
issues). The two-core run is of an earlier tree, before a change to the
demo table's error limits and before the memory test flush scenarios and
demo D14, and was stopped at the start of `make mutants`; the six-core
`make mutants` of an earlier run on the same machine took 980 s, so on two
cores it would take about three times that, and the whole run about 1 h 25
min: the one-hour target is missed (known issues).

## Known issues

A line and a reason each. None fails CI.

- Besides the defaults, the top level runs at two parameter sets only (set A
  and set B); other values of the specification's legal ranges, and
  CAP_DEPTH other than 64, are not run. The directed cases whose expectations
  are written for the default timing are not run at these sets
  (`EXCLUDED_AT_SETS` in `tests/run_tests.py` gives each with its reason).
  The system bench builds at the default parameters only.
- Mutant M02 (reset value of the host controller's received-byte index) is
  waived as equivalent without a proof: every frame starts with
  `frame_start`, which reloads the index; eqy was not run on it.
- The fault demos D03 and D06 run with a simulator error limit of 2, and D10
  with 3, as several assertions fail on the same edge and Verilator reports
  them in its own order (`tests/mutants/demos.tsv`). `make mutants` builds the
  copies' top bench at `-O0`, not at the `-O2` of `make test`.
- Some bound assertions have not been seen firing on a planted fault; they
  are listed in `formal/README.md` (among them the new AHB, drain control,
  arbiter and APB decoder properties named there). `a_loop_depth_max` cannot
  fail by construction. The external stop checker was seen firing on its
  faults only with a stimulus that is not in the tree.
- The fetch proof cuts the program RAM's read data free and assumes only that
  a word read from a written address is the ENDLOOP word exactly when the
  fetch unit's ENDLOOP map marks it; that link is by construction, not
  proved. The host and FIFO proofs' base cases are too short to reach a
  five-byte frame or a full FIFO, so faults there show as UNKNOWN, which
  `make formal` also fails. The drain engine's proofs assume the AHB slave's
  two-cycle response rule; the time-sync proof assumes the APB requester's
  rule that an access keeps its setup's address and data.
- The checkers, the test-plan cover checkers, the formal harnesses and the
  system bench's hook scenarios read internal names of the units (loop stack,
  pointers, TAP state, the wrapper's array ports, the system top's hook
  wires); renaming them breaks the bind, the build or the proof (nothing
  passes silently). The test-plan points for ABORT on a HALT and on a faulty
  word are aimed by cycle counting (case `cov_abort_kinds`).
- In the system bench's hook scenarios the model takes the hook inputs from
  the design's hook wires (stimulus at the core boundary); what each
  companion drives on a hook is checked against that companion's own
  reference in its scenarios.
- Random stops rarely cut a DAC frame: of the 2,000 random programs, 131 stop
  a program that sends DAC frames and 8 cut one. ABORT in the middle of a
  frame and on the edge of its last SCK fall are covered by the directed
  cases `abort_dac`, `dac_vcd` and `corner_dac_last_fall`.
- Hold repair to its 0.3 ns margin, with the 0 ns minimum port delays, adds
  903 hold buffers (899 after clock tree synthesis, 4 after global routing),
  12% of the standard cells; the router warns
  that the macro pins are off its grid (DRT-0418) but routes them with no
  violation. The fast corner pairs cell libraries at -40 C with macro
  libraries at -55 C, the only ones the PDK ships.
- `flow/logic.mk` (the companion tops without the SRAM macros) sets no hold
  repair margin, so their port paths would be repaired to 0 ns, where
  `elver_top` aims at 0.3 ns; none of those tops has been laid out.
- The SRAM macro build of `elver_ram_1r1w` covers 64-word memories up to 44
  bits wide; other 64-word shapes stop its elaboration.
- Drain engine: a burst cut by a host CLEAR_FIFO still runs to its end on the
  bus (a defined-length burst is not cut) and writes memory beyond the ring's
  write index, which does not move (drain engine page, section 6). A memory
  BIST started while the drain engine has a burst in flight clears the FIFO
  the same way (the BIST refuses only while the sequencer is busy). With an
  IDLE_TIME below 16 remainders go out as singles, which do not keep pace
  with back-to-back SAMPLE records in the worst case; the throughput claim is
  for IDLE_TIME >= 16 (reset value 256). The relational mutants of the AHB
  master that survive `tb_drain` are proved equivalent by eqy and sby files
  in `tests/mutants/` that are run by hand, not by CI; which of them the
  earlier trial's blind mutant was is not recorded. The reference of
  `tb_drain` keeps a flush requested in the cycle of an ERROR response
  pending, where the page and the engine cancel it, and keeps a request in
  the done cycle of a flush pending, where the engine takes it into the
  flush that completes (the page does not say which); no stimulus of the
  bench falls in those cycles.
- Memory test flush scenarios: `tb_sys:mbist_flush_stream_host` passes on
  the tree before the host streamer's flush mend too (the stale commit
  reaches a FIFO with nothing taken and is ignored, so no pin or record
  differs); it fails only with the host controller's checker rule and the old
  streamer, which was shown on a copy outside the tree. The other three fail
  on the old tree with `a_take_within_level`. The host proof's base case is
  too short to reach a STREAM take, so the old streamer shows there as
  UNKNOWN (which `make formal` fails); its counterexample came from a
  bounded run of depth 60 outside CI.
- Memory test: the core sees memory test while either memory's test mode is
  high, so a test of the capture memory alone also leaves every program word
  unwritten, and a test of the program memory alone also empties the FIFO
  (specification, section 17). The macros' physical column interleave is not
  modelled: the backgrounds are defined by logical address and bit. BIST
  fail reporting is exercised in `tb_mbist` with fault models, not at the
  system top; the RUN refusal after a test is two cycles (one more than after
  a stop).
- HK monitor: its eight limits each have their own comparators and counters
  (7,104 cells after synthesis), where one record a cycle would allow one
  shared datapath. The reset limits are neutral only for unsigned inputs
  (HK monitor page, section 5). Its interrupt follows the registers on the
  same edge, the time sync's and BIST's one edge later: each page gives its
  own timing.
- Time sync: `tload_fine_o` is a constant 0, not a flop (time-sync page);
  NB_SECOND_DESYNC_P = 0 is not refused at elaboration and then never
  signals desync; an accepted pulse in the cycle of a STOP still loads the
  time base (documented). The default one-second period is never simulated
  (the benches program short periods).
- The APB decoder's bound "access completes" property uses a bound of 16
  access cycles; a slower slave would trip it (the project's slaves answer in
  one).
- JTAG: no boundary scan (no EXTEST, SAMPLE or PRELOAD); the default IDCODE's
  manufacturer field is a placeholder (0x000) for the integrator. TCK held
  high across the TRST_N release and an IDCODE with bit 0 clear are not
  tested; simulation has no metastability, so the late synchronizer sample
  that the TMS/TDI hold time of 2 cycles allows for is not shown. An APB BIST
  start in the same cycle as a JTAG one is replaced by the JTAG start without
  a flag.
- `elver_mbist_ctrl.sv` reaches 94.1% of its lines and 87.9% of its
  branches in `make coverage`: read on the annotated source, the misses are
  function bodies: the constant function that builds the column-stripe
  word at elaboration, and case items of functions that the controller calls
  from several places (the M0 element and the column background, which
  `tb_mbist` runs, show as missed among them), so Verilator's coverage of
  inlined functions seems to miss calls; not analysed further. Not excluded,
  as the rule for exclusions is unreachable code only.
- Two benches (`tb_apb_dec`, `tb_tsync`) hold an environment module and the
  bench top in one file.
- Repeated code (`duplicates`): the APB slave front end (setup decode,
  PREADY, PSLVERR and PRDATA flops) is written once per register block
  (drain engine, HK monitor, time sync, BIST) rather than as one shared
  unit; the unit benches repeat their APB drivers, AHB and clock helpers, and
  the formal harnesses repeat reset and stimulus set-up. Not factored.
- CI on eight cores took 40 min 8 s in the last run, over the 30 minutes
  of the target (25 min 24 s in an earlier run, before the memory test flush
  scenarios and demo D14). Most of it is the system bench's build, in
  `make test`, `make coverage` and the mutant copies that run `tb_sys`: 503 s
  in `make test`, 439 s of it the C++ compile of one coroutine of about
  85,000 lines into which Verilator inlines every scenario task (the flush
  scenarios grew its file from 3.95 MB to 5.76 MB). Verilator refuses a
  dispatch task kept out of line (it reads the bench's variables); running
  each scenario group from its own process would split it. Not done yet.
- CI on two cores takes longer than the hour the target allows: 38 min 44 s
  up to and including `make formal`, and `make mutants` (about 16 minutes on
  six cores) was not measured there (section "CI time"). Most of the time is
  Verilator builds: the three parameter sets of `tb_top`, the system bench,
  every unit bench, their coverage builds, and one build per mutant copy.
  Not reduced yet.
- The system top has not been placed and routed (`make pnr
  BLOCK=elver_sys_top` was not run), nor any companion top alone; their
  figures are after synthesis and floorplan only. Gate-level simulation of
  the system top is the BIST bench on the synthesized netlist only.
