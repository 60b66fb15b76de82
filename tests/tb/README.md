# Top-level testbench

`tb_top` runs `elver_top` against the C reference model
(`tests/model/elver_model.c`) through DPI-C, one model step per rising edge of
`clk_i`. Stimulus comes from case files (`tests/cases/README.md` gives the
format); `tests/run_tests.py` builds the bench once with Verilator and runs
every case.

| file | content |
|---|---|
| `tb_top.sv` | clock, DUT, model stepping and comparison, SPI host, trigger driver, latency measurement, case interpreter, VCD writer |
| `tb_adc.sv` | behavioral ADC: eight channels, four housekeeping inputs behind HK_SEL, one shared bus |
| `tb_dac.sv` | behavioral DAC: deserializes SYNC frames |
| `tb.f` | file list of the bench |

## Running

    python3 tests/run_tests.py

builds into `build/test/` and ends with one line `N passed, N failed`.
`--only PART` (repeatable: `selftest`, `units`, `directed`, `random`, `sets`),
`--build-dir DIR` and `--jobs N` run a part of it, in another folder, on fewer
cores.

`tb_top` has the design parameters `CONV_CYCLES_P`, `DAC_FRAME_LEN_P`,
`DAC_DIV_P` and `FINE_DIV_P` (defaults from `elver_pkg`); it passes them to
`elver_top` and to `elver_model_init`, and sizes the behavioral ADC and DAC
with them. The runner builds the defaults into `build/test/obj/` and each
other parameter set into `build/test/obj_<set>/` (Verilator `-G`), with the
set's random programs in `build/test/random_<set>/`.

The simulator takes these plusargs:

| plusarg | effect |
|---|---|
| `+case=FILE` | run one case |
| `+list=FILE` | run every case named in FILE (one path a line) in one process, with a reset before each; prints `PASS name` or `FAIL name: reason` per case and `TB_DONE` at the end |
| `+vcd=FILE` | dump the design's `dac_sdo_o`, `dac_sck_o`, `dac_sync_no` as a VCD (timescale 1 ns) |
| `+dac_words=FILE` | write the DAC words deserialized from the model's predicted DAC pins, one hex word a line |
| `+verilator+rand+reset+2 +verilator+seed+N` | random initial state of every flop and RAM bit (the runner always gives them) |

To repeat one case with the runner's build:
`build/test/obj/tb_sim +case=tests/cases/NAME.case +verilator+rand+reset+2
+verilator+seed+1`; a random case's file stays in `build/test/random/`.

The build uses `--x-initial unique --x-assign unique --assert` and includes
the bound checkers of `rtl/checkers/checkers.f` when that file exists. A
failing assertion stops the simulator; the runner reports the case that was
running as failed and runs the remaining cases of its list in a new process.

## Timing of the bench

The clock period is 20.345 ns (49.152 MHz), with a timescale of 1 ps. Every
asynchronous input (SPI pins, `trig_i`, `rst_ni`) changes at least 2 ns away
from a rising edge of `clk_i`: the SPI host computes each edge time and
moves it later when it falls near a clock edge, so half periods only grow.
The ADC drives its bus 3 ns after the edge that moves the enables or the
sample clock. The model is therefore given exactly the values the design
samples on each edge.

## Checks

- **Pins, every cycle.** On each rising edge the bench steps the model with
  the sampled inputs; in the middle of the following cycle it compares all 22
  output pins of the design with the model's prediction (the packed layout of
  `elver_model.h`). MISO is a pin, so every status byte and every streamed
  record bit is checked through the model.
- **Capture pushes, every cycle.** `u_dut.u_core.push_bus` (push, tag, payload,
  pair_first, pair_second) is compared with `elver_model_push` in the same
  cycle, whether or not the FIFO accepts the record.
- On the first mismatch the bench prints the cycle (counted from the case's
  reset), the pin or field, expected and actual values, the model's run
  state, error, FIFO level and flags, and the last 16 events (host frames,
  trigger and reset changes, pin changes predicted by the model, pushes),
  and fails the case. It then clocks the design and the model for
  CONV_CYCLES + 2 more edges with the stimulus held before it ends the case,
  so that the bound assertions and the behavioral ADC and DAC checks report
  what they see of the same fault (their messages land between the `CASE`
  block and the `FAIL` line); the verdict stays the first mismatch.
- **Spec checks of the case** (`expect_*` lines): the SPI host decodes the
  MISO bytes of each frame (status, read-back word, time, READ_ID bytes,
  records) and the case compares them with values written from the
  specification, independently of the model.
- **ADC.** Each of the twelve sources takes a new value at every sample-clock
  rising edge. The bus carries the enabled source's value while exactly one
  enable is low and a junk value otherwise. The ADC fails the case when two
  enables are low in the same cycle, and when a capture edge (CONV_CYCLES
  edges after a sample-clock rise) finds no source driving the bus in the
  cycle before it. A conversion is forgotten when the model predicts that the
  sequencer has stopped (ABORT or reset cut the SAMPLE).
- **DAC.** Two deserializers take SDO on SCK falling edges while SYNC is
  low: one on the design's pins (`expect_dac_*`), one on the model's
  predicted pins (`+dac_words`). Both sample their pins once a cycle, in the
  middle of the cycle, so that an SCK fall and a SYNC rise on the same clock
  edge (a stop on the edge of a frame's last fall, which the specification
  leaves undefined) count alike on both: the bit is not taken and the frame
  is short. A frame that is not exactly DAC_FRAME_LEN bits fails the case
  unless `expect_dac_bad` (an exact count, for an ABORT at a known time) or
  `expect_dac_bad_max` (a bound, for a stop at a random time) allows it.
- **DAC words, end of case.** The design's deserializer must hold the
  model's words one for one: the same number of complete frames, the same
  values in order, and the same number of frames that were not
  DAC_FRAME_LEN bits (with the same bit count in the last of them).
- **Watchdog.** A case still running 2,000,000 cycles after its reset fails
  (`watchdog N` changes the limit); `wait_stop` has its own limit.
- A case file that cannot be opened, a line that does not parse, a
  measurement that never completes, a simulator crash: all are failures.

## Latency measurements

`measure NAME REF PINS MAX` (see the case format) counts core clock edges
after the reference event up to and including the edge that changes the
pin, as the specification's section 2 defines latency, and the time from the
event to that edge in ns. The case `latency` measures:

| name | reference | first action | limit |
|---|---|---|---|
| `run_sel_ch` | last SCK rise of RUN | SEL CH3: OE falls | 6 cycles, 122 ns |
| `run_sel_hk` | same | SEL HK2: HK_SEL changes | 6 cycles |
| `run_sample` | same | SAMPLE first: NO_SOURCE, error_o rises (RUN selects no source) | 6 cycles |
| `run_dacw` | same | DACW: SYNC falls | 6 cycles |
| `run_cal_on` | same | CAL on: CAL_EN rises | 6 cycles |
| `run_wait` | same | WAIT n: running_o rises | 6 cycles |
| `trig_sample`, `trig_cal`, `trig_dacw`, `trig_sel` | trig_i rise under WAIT_TRIG | sample clock, CAL_EN, SYNC, OE | 4 cycles |
| `abort` | last SCK rise of ABORT | safe state | 5 cycles: byte cycle at edge 3, then at most 2 |
| `reset_op` | rst_ni fall | safe state | 2 cycles |
| `readback` | stream of 250 records at SCK 12.288 MHz while SAMPLE + WAIT 142 pushes one record every 160 cycles | valid records per second | at least 307,200, no overflow |

The runner reads the `MEASURE` lines, prints the table and checks the limits
again; a missing figure fails the test.
