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

## Repository

| path | content |
|---|---|
| `doc/spec.rst` | specification: pins, parameters, instruction set and timing, loops, errors, host commands, records, FIFO rates, latency budgets, integration |
| `doc/drain.rst` | AHB burst drain engine: pins, APB registers, records in memory, ring, commit and rewind rules, burst timing, throughput |
| `doc/system.rst` | system top `elver_sys_top`: block diagram, ports, what attaches where |
| `doc/jtag.rst` | JTAG front end (TAP, instructions, CMD frames, timing) and the command-port arbiter shared with SPI |
| `rtl/` | the units (`elver_*.sv`, one module or interface per file), `elver.f` file list |
| `rtl/checkers/` | bound SVA checker modules and their `bind`s, `checkers.f` (never synthesized) |
| `rtl/lint/` | Verilator lint waivers (each with its reason), Yosys elaboration check |
| `tests/model/` | C reference model (DPI-C; parameters at initialisation; SPI-pin and command-port entries) and its stand-alone self-test |
| `tests/tb/` | top-level testbench: model comparison on every cycle, SPI host, behavioral ADC and DAC |
| `tests/unit/` | unit benches, each with its own reference written from the specification |
| `tests/cases/` | directed test cases (inputs written by the project) |
| `tests/gen/` | random program generator on fixed named seeds |
| `tests/sigrok_dac.sh` | decodes the DAC pins of a VCD with sigrok-cli's SPI decoder |
| `tests/run_tests.py` | test runner |
| `formal/` | SymbiYosys proofs (single OE; reset and ABORT to the safe state) |
| `flow/` | OpenROAD flow settings, SDC, report script |
| `.ci/run` | CI entry point |

## Build and test

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, Python 3,
gcc, sigrok-cli (Debian package), SymbiYosys (for `make formal`) and the
OpenROAD flow with the IHP SG13G2 platform in `$FLOW_HOME` / `$PDK_ROOT` (for
`make synth`).

The test command (what CI runs, through `.ci/run`, which first installs the
Debian packages it needs):

    make lint test elab

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` lint of the design with the waiver file, slang `-Werror` on the design and checkers, Verible format check of every `.sv` |
| `make test` | builds the top-level bench at the default parameters and at two other parameter sets and runs the model self-test, the unit benches, every directed case, the sigrok DAC decode and 2,000 random programs at the defaults, then at each other set the directed cases that apply and 500 random programs; ends with `N passed, N failed` |
| `make elab` | Yosys `read_slang` of the whole design; fails on a latch, combinational loop, undriven or multiply driven net or an asynchronous reset |
| `make formal` | every `formal/*.sby` (outside CI) |
| `make synth` | OpenROAD flow to floorplan on IHP SG13G2 and a report of cells, area and worst paths (outside CI) |

All output goes under `build/`; the flow runs in `FLOW_WORK` (default
`/tmp/elver_flow`).

## What works today

Every unit of the specification (section 1, "Units") is built and wired into
`elver_top` with its final flat ports. On the last run of `make test`:

- the model self-test and every unit bench in `tests/unit/` passed (each unit
  against its own reference written from the specification, every output
  compared on every cycle);
- every output pin and every capture push matched the C reference model on
  every cycle in all directed cases (including the cycle-aimed
  `corner_*` cases) and in 2,000 of 2,000 random programs (four named seeds,
  alpha to delta), with the bound checkers and random initial state on;
- the sigrok-cli SPI decoder decoded the same DAC words as the model expects;
- at the two other parameter sets that `make test` also builds, set A
  (CONV_CYCLES 8, DAC_FRAME_LEN 20, DAC_DIV 4, FINE_DIV 750) and set B
  (CONV_CYCLES 16, DAC_FRAME_LEN 12, DAC_DIV 2, FINE_DIV 5), every output pin
  and capture push matched the model on every cycle in the directed cases that
  apply (46 at set A, 37 at set B) and in 500 of 500 random programs each
  (seeds echo and foxtrot); these figures are from the runner's `--only sets`
  part, run on its own;
- the measured targets (test `latency`, run by `make test`):

| figure | measured | target |
|---|---|---|
| RUN to first pin action, first instruction SEL to a channel (OE falls after break-before-make) | 5 cycles, 91.6 ns after the last SCK rise | at most 6 cycles, 122 ns |
| RUN to first pin action, first instruction SEL HK, DACW, CAL on, WAIT (running_o), SAMPLE (no source yet: error_o) | 4 cycles | at most 6 cycles |
| trig_i rise to first action under WAIT_TRIG (SAMPLE, CAL, DACW next) | 3 cycles | at most 4 |
| trig_i rise to first action, SEL next | 4 cycles | at most 4 |
| ABORT to the safe state | 1 edge after the byte is complete (4 after the last SCK rise) | within 2 |
| reset in operation to the safe state | 1 edge | within 2 |
| readback at SCK = 12.288 MHz | 307,200 records/s, no overflow | 307,200 records/s |
| jitter | every pin event on the cycle the model predicts | zero |

The sample rates that cannot overflow are tabulated with their arithmetic in
the specification, section 8 (sustainable rates).

Formal (`make formal`, outside CI): single OE on `elver_adc_port` and reset
and ABORT to the safe state on the execute stage, ADC port and DAC
serializer, both proved by k-induction.

Synthesis (`make synth`, to floorplan, outside CI), IHP SG13G2, slow corner,
20.345 ns clock, 20% of the period as input and output delay on every port:

| figure | value |
|---|---|
| cells | 23,897 (4,757 sequential; over 4,000 of them the flops of the two memory arrays) |
| cell area | 442,804 um2, 55% of a 900 x 900 um core |
| worst setup slack | +14.89 ns (`rst_ni` into the host controller's response register, before reset buffering) |
| worst flop-to-flop setup slack | +14.93 ns (time base prescaler through the fine carry into the coarse counter) |
| worst hold slack, fast corner | +0.17 ns (inside the trigger synchronizer) |

## Known issues

A line and a reason each. None fails CI.

- The cell count (23,897 at floorplan) is high for a block of this size; the
  two memories are flop arrays of 4,096 bits in all. Not a figure of the
  specification; not reduced yet.
- Besides the defaults, the top level runs at two parameter sets only (set A
  and set B above); other values of the specification's legal ranges, and
  CAP_DEPTH other than 64, are not run. The directed cases whose expectations
  are written for the default timing are not run at these sets (6 at set A,
  15 at set B; `EXCLUDED_AT_SETS` in `tests/run_tests.py` gives each with its
  reason).
- Coverage, mutation and `make pnr` targets are not built yet; no gate-level
  simulation has been run.
- Random stops rarely cut a DAC frame: of the 2,000 random programs, 131 stop
  a program that sends DAC frames and 8 cut one. ABORT in the middle of a
  frame and on the edge of its last SCK fall are covered by the directed
  cases `abort_dac`, `dac_vcd` and `corner_dac_last_fall`.
- The behavioral ADC's contention and "capture while undriven" checks run in
  every case but have not been seen firing on a planted fault.
- Some bound assertions have not been seen firing on a planted fault; they are
  listed in `formal/README.md`.
- The loop-stack checker binds to the fetch unit's internal register names,
  so renaming them breaks the bind (the build fails; nothing passes silently).
