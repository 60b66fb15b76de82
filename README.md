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
`doc/spec.rst`.

**Release 1.0 of the sequencer** (`elver_top`; READ_ID answers version
1.0): every feature of the specification is built, the verification closure
targets pass (`make coverage`, `make formal`, `make mutants`) and the layout
closes (`make pnr`). The figures below say which make target measured each.
Two companion blocks of the next release, the AHB burst drain engine and the
JTAG front end, are built and tested on their own and in the system top
`elver_sys_top`; `elver_top` keeps its ports and cycle behaviour.

## Repository

| path | content |
|---|---|
| `doc/spec.rst` | specification of the sequencer: pins, parameters, instruction set and timing, loops, errors, host commands, records, FIFO rates, latency budgets, integration, implementation, test plan |
| `doc/drain.rst` | AHB burst drain engine: pins, APB registers, records in memory, ring, commit and rewind rules, burst timing, throughput |
| `doc/jtag.rst` | JTAG front end (TAP, instructions, CMD frames, timing) and the command-port arbiter shared with SPI |
| `doc/system.rst` | system top `elver_sys_top`: block diagram, ports, what attaches where |
| `rtl/` | the sequencer's units (`elver_*.sv`, one module or interface per file), `elver_core` (every unit but the SPI slave), `elver_top`, file list `elver.f` |
| `rtl/drain/`, `rtl/jtag/`, `rtl/sys/` | the drain engine (`drain.f`, top `elver_drain_top`), the JTAG front end and arbiter (`jtag.f`, top `elver_jtag_top`), the system top (`sys.f`) |
| `rtl/checkers/` | bound SVA checker modules and their `bind`s: `checkers.f` (sequencer, test-plan cover points), `drain_checkers.f`, `jtag_checkers.f` (never synthesized) |
| `rtl/lint/` | Verilator lint waivers (each with its reason), Yosys elaboration checks |
| `tests/model/` | C reference model (DPI-C; parameters at initialisation; SPI-pin and command-port entries) and its stand-alone self-test |
| `tests/tb/` | top-level testbench: model comparison on every cycle, SPI host, behavioral ADC and DAC |
| `tests/unit/` | unit benches and system-top benches, each with its own reference written from its specification |
| `tests/cases/` | directed test cases (inputs written by the project) |
| `tests/gen/` | random program generator on fixed named seeds |
| `tests/coverage/` | coverage script and its exclusions |
| `tests/mutants/` | the mutant and fault-demo tables (deliberate test bugs) and their script |
| `tests/gls/` | gate-level bench and the C driver that writes its expected pin trace |
| `tests/sigrok_dac.sh` | decodes the DAC pins of a VCD with sigrok-cli's SPI decoder |
| `tests/run_tests.py` | test runner |
| `formal/` | SymbiYosys proofs with cover runs (`formal/README.md`) |
| `flow/` | OpenROAD flow settings, SDC, PDN and macro placement scripts, report script |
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
| `make lint` | Verilator `-Wall` lint with the waiver files and slang `-Werror` with the checkers, of `elver_top`, `elver_drain_top`, `elver_jtag_top` and `elver_sys_top`; Verible format check of every `.sv` |
| `make test` | builds the top-level bench at the default parameters and at two other parameter sets and runs the model self-test, every unit and system-top bench, every directed case, the sigrok DAC decode and 2,000 random programs at the defaults, then at each other set the directed cases that apply and 500 random programs; ends with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of each of the four tops; fails on a latch, combinational loop, undriven or multiply driven net or an asynchronous reset |
| `make coverage` | builds the top-level bench and every unit bench with Verilator line and user coverage, runs every directed case, the first 100 random programs of each named seed and every unit bench, merges the data with `verilator_coverage`, prints lines and branches (if/else arms, case items, ternary arms) per RTL file and the hits of every test-plan cover point (specification, section 16); fails below 90% of lines or branches, on an RTL file that no bench reaches, on a cover point never hit or on a failing case |
| `make formal` | every `formal/*.sby` (k-induction proofs and their cover runs); one line per file, fails on anything but a full pass |
| `make mutants` | 30 one-line RTL faults on lines drawn with `shuf` and nine fault demos, each applied to its own copy of the tree under `build/mutants/`; each fault's named test must fail on its copy, a demo's with its check's message (`tests/mutants/README.md`) |
| `make drain-rate` | drain engine throughput from `tb_drain`: sustained records per second with back-to-back SAMPLE records at 0 and 4 wait states, burst latency and peak FIFO level (drain engine page, section 9) |
| `make jtag-latency` | RUN and ABORT over JTAG at the system top in core edges after the TCK rise of bit 7 of the command byte, and the streaming rate at TCK = clk/8, from `tb_sys_jtag` (JTAG page, section 10) |
| `make synth` | OpenROAD flow to floorplan on IHP SG13G2 and a report of cells, area and worst paths (outside CI) |
| `make pnr` | OpenROAD flow through detailed routing; passes with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners, then runs `make gls` on the routed netlist (outside CI, before a release) |
| `make gls` | gate-level test from X of the synthesized (`1_2_yosys.v`) or routed (`GLS_NETLIST=6_final.v`) netlist in Icarus with the PDK's cell and SRAM models (outside CI) |

All output goes under `build/`; the flow runs in `FLOW_WORK` (default
`/tmp/elver_flow`).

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
| line coverage, every RTL file | 1,061 of 1,061 (100.0%) over every file of `rtl/**/*.f`; 617 of 617 in the sequencer's `rtl/elver.f` | 90% | `make coverage` |
| branch coverage, every RTL file | 497 of 498 (99.8%; the one miss an `else` of the drain engine's control unit), one exclusion with its reason (`tests/coverage/exclusions.txt`); every sequencer file 100% | 90% | `make coverage` |
| test-plan cover points | 95 of 95 hit (specification, section 16) | all | `make coverage` |
| formal | 10 of 10 `.sby` pass: five k-induction proofs (single OE and break-before-make; reset and ABORT to the safe state; capture FIFO; fetch loop stack and no fetch bubble; host port) and their five cover runs | all | `make formal` |
| mutants | 29 of 30 killed, one waived with its reason; 9 of 9 fault demos fire their check | survivors: a test, a proof or at most two waivers | `make mutants` |
| cells | 7,240: 7,237 standard cells (793 flops, 1,419 timing repair buffers) and 3 SRAM macros; 12,285 fill and decap cells besides | -- | `make pnr` |
| cell area | 237,157 um2 (131,389 um2 of it macros), 59.6% of the 1120 x 360 um core; die 1160 x 400 um | -- | `make pnr` |
| setup WNS, slow / fast corner, 20.345 ns, 20% of the period as I/O delay on every port | +7.242 ns / +14.577 ns | >= 0 | `make pnr` |
| hold WNS, slow / fast corner | +0.481 ns / +0.200 ns | >= 0 | `make pnr` |
| no-bubble fetch path, program RAM read data to its read address, slow corner | arrival 12.620 ns, required 21.477 ns, slack +8.857 ns | >= 0 | `make pnr` |
| router DRC violations / unrouted nets / ports without a delay | 0 / 0 / 0 | 0 | `make pnr` |
| gate-level test from X, routed netlist | 8,251 cycles, every pin known and equal to the C model on every cycle after the first reset edge | pass | `make gls` (run by `make pnr`) |

The sample rates that cannot overflow are tabulated with their arithmetic in
the specification, section 8 (sustainable rates). The memories are IHP
SG13G2 two-port SRAM macros in the implementation (specification, section
15); the RTL simulations use the wrapper's behavioral array, which returns an
unknown word on a read of the address written on the same edge, and a bound
checker flags any use of such a word in every simulation.

The last `make pnr` took 35 minutes on 4 cores; the last `.ci/run` took
22 minutes 7 s on 8 cores from a clean clone with an empty HOME (lint 3 s, test 596 s, elab 1 s, coverage 469 s, formal 32 s, mutants 225 s).

What was not run for the release: `make pnr` on `elver_drain_top`,
`elver_jtag_top` or `elver_sys_top` (the flow builds `elver_top` only);
gate-level simulation with timing (`make gls` is zero-delay, `-gno-specify`)
and of more than one case; KLayout DRC and LVS sign-off decks (only the
router's DRC check); coverage at parameters other than the defaults.

## Companion blocks

| figure | measured | make target |
|---|---|---|
| drain engine, back-to-back SAMPLE records (one per 17 cycles), 0 wait states | 2,891,302 records/s, no FIFO overflow, peak FIFO level 9, burst latency 26 cycles | `make drain-rate` |
| the same, 4 wait states per beat, grant within 4 cycles | 2,891,302 records/s, no FIFO overflow, peak FIFO level 13, burst latency 90 cycles (bound 91) | `make drain-rate` |
| RUN over JTAG to the first pin action, after the TCK rise of the RUN byte's bit 7 | 4 edges (5 with a SEL to a channel first) | `make jtag-latency` |
| ABORT over JTAG to the safe state | 4 edges after the TCK rise of bit 7 | `make jtag-latency` |
| streaming over JTAG at TCK = clk/8 | 320 cycles a record, 153,600 records/s | `make jtag-latency` |

The drain engine's unit bench (`tb_drain`), the owner switch's
(`tb_capr_switch`), the TAP's (`tb_jtag`), the arbiter's (`tb_jtag_arb`) and
the two system-top benches (`tb_sys_drain`, `tb_sys_jtag`, both against the
C model) run in `make test` (`tests/unit/README.md`).

## Known issues

A line and a reason each. None fails CI.

- Besides the defaults, the top level runs at two parameter sets only (set A
  and set B); other values of the specification's legal ranges, and
  CAP_DEPTH other than 64, are not run. The directed cases whose expectations
  are written for the default timing are not run at these sets
  (`EXCLUDED_AT_SETS` in `tests/run_tests.py` gives each with its reason).
- Mutant M02 (reset value of the host controller's received-byte index) is
  waived as equivalent without a proof: every frame starts with
  `frame_start`, which reloads the index; eqy was not run on it.
- The fault demos D03 and D06 run with a simulator error limit of 2, as two
  assertions fail on the same edge and Verilator reports them in its own
  order (`tests/mutants/demos.tsv`). `make mutants` builds the copies' top
  bench at `-O0`, not at the `-O2` of `make test`.
- Some bound assertions have not been seen firing on a planted fault; they
  are listed in `formal/README.md`. `a_loop_depth_max` cannot fail by
  construction (two one-bit stack flags).
- The fetch proof cuts the program RAM's read data free and assumes only that
  a word read from a written address is the ENDLOOP word exactly when the
  fetch unit's ENDLOOP map marks it; that link is by construction, not
  proved. The fetch proof has no RAM-conflict property (the bound SVA has).
  The host and FIFO proofs' base cases are too short to reach a five-byte
  frame or a full FIFO, so faults there show as UNKNOWN (a failed induction
  step), which `make formal` also fails (`formal/README.md`).
- The checkers, the test-plan cover checker and the formal harnesses read
  internal names of the units (loop stack, word in flight, pointers, TAP
  state); renaming them breaks the bind or the proof (the build or the run
  fails; nothing passes silently). The test-plan points for ABORT on a HALT
  and on a faulty word are aimed by cycle counting (case `cov_abort_kinds`);
  a change of the bench's SPI frame timing can move them, and `make
  coverage` then reports them as never hit.
- Random stops rarely cut a DAC frame: of the 2,000 random programs, 131 stop
  a program that sends DAC frames and 8 cut one. ABORT in the middle of a
  frame and on the edge of its last SCK fall are covered by the directed
  cases `abort_dac`, `dac_vcd` and `corner_dac_last_fall`.
- The `tb_sys_jtag` bench takes about 8 minutes to build with Verilator; it
  is most of `make test`'s 10 minutes and a large part of `make coverage`'s
  8.
- The hold repair margin of 0.3 ns adds 869 hold buffers; the router warns
  that the macro pins are off its grid (DRT-0418) but routes them with no
  violation. The fast corner pairs cell libraries at -40 C with macro
  libraries at -55 C, the only ones the PDK ships.
- The SRAM macro build of `elver_ram_1r1w` covers 64-word memories up to 44
  bits wide; other 64-word shapes stop its elaboration.
- Drain engine: a burst cut by a host CLEAR_FIFO still runs to its end on the
  bus (a defined-length burst is not cut) and writes memory beyond the ring's
  write index, which does not move (drain engine page, section 6). With an
  IDLE_TIME below 16 remainders go out as singles, which do not keep pace with
  back-to-back SAMPLE records in the worst case; the throughput claim is for
  IDLE_TIME >= 16 (reset value 256). One blind mutant of the AHB master
  (a relational operator) survived `tb_drain` in its author's trial and was
  not analysed. `tb_drain` has one directed reset in operation and no random
  resets. The checkers `a_seq_in_kb`, `m_setup_then_access`, `m_access_ends`
  and the APB reset-value check have not been seen firing.
- JTAG: no boundary scan (no EXTEST, SAMPLE or PRELOAD); the default IDCODE's
  manufacturer field is a placeholder (0x000) for the integrator. TCK held
  high across the TRST_N release and an IDCODE with bit 0 clear are not
  tested; simulation has no metastability, so the late synchronizer sample
  that the TMS/TDI hold time of 2 cycles allows for is not shown.
- The system top has no reset-to-known-outputs check and no layout.
