# Top-level and system-top testbenches

`tb_top` runs `elver_top` against the C reference model
(`tests/model/elver_model.c`) through DPI-C, one model step per rising edge of
`clk_i`. Stimulus comes from case files (`tests/cases/README.md` gives the
format); `tests/run_tests.py` builds the bench once with Verilator and runs
every case. `tb_sys` runs `elver_sys_top` (section "System-top bench"
below). Both use the bench package `tb_bench_pkg`.

| file | content |
|---|---|
| `tb_bench_pkg.sv` | the model's DPI-C entries and packed pin layout, the per-cycle comparison of the sequencer pins (`compare_pins`) and of the capture push (`compare_push`), and the SPI host class `tb_spi_host`: frames of bits or bytes in three timings (`SPI_OFFGRID`: SCK period and phase in ns, every change 2 ns from a clock edge; `SPI_GRID`: whole core cycles; `SPI_RANDOM`: random margins above the specification's minimums, CS_n edges placeable in a given cycle), and the helpers `command`, `write_word`, `load_program`, `read_word`, `read_status`, `stream`, `wait_not_running` |
| `tb_spi_if.sv` | the SPI host's pins with the core clock, a cycle count, and the host's notes to its bench (frame starts, the rise of the command byte's last bit) |
| `tb_top.sv` | clock, DUT, model stepping and comparison, trigger driver, latency measurement, case interpreter, VCD writer; its SPI host is `tb_spi_host` in `SPI_OFFGRID` timing |
| `tb_adc.sv` | behavioral ADC: eight channels, four housekeeping inputs behind HK_SEL, one shared bus |
| `tb_dac.sv` | behavioral DAC: deserializes SYNC frames |
| `tb.f` | file list of `tb_top` |
| `tb_sys.sv`, `tb_sys.f` | the system-top bench and its file list; in `tb_sys.sv`, section "design under test", every pin of `elver_sys_top`, its one instance and the core hook signals the model takes |
| `tb_sys_jtag_host.svh` | JTAG scans and CMD frames through the adapter model (one server process), host commands over JTAG |
| `tb_sys_apb.svh` | AHB slave memory and arbiter model (a scenario sets the limits of its random wait states and grant delay and its RETRY rate), APB driver over the 16-bit system address map |
| `tb_sys_scenarios.svh` | the list of scenario groups |
| `tb_sys_drain.svh`, `tb_sys_jtag.svh`, `tb_sys_xabort.svh`, `tb_sys_hooks.svh`, `tb_sys_mbist_flush.svh` and the companion groups | the scenario groups |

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

## System-top bench

`tb_sys` builds `elver_sys_top` once (`tb_sys.f`) and runs one scenario a
process: `tb_sys +scenario=NAME`; `+scenario=list` prints a `SCENARIO NAME`
line for each. A scenario passes when it prints `PASS tb_sys:NAME`; the
runner (`tests/run_tests.py`, after the unit benches) and `make coverage`
run every listed scenario in parallel and report it as `tb_sys:NAME`. Each
scenario starts from a reset with its own fixed seed (from its name), under
the cycle watchdog of `tests/unit/tb_unit_shell.sv`.

Checked on every cycle, whatever the scenario:

- The SPI reference (sequencer specification, section 12), the JTAG
  reference `tests/unit/tb_jtag_ref.sv` (JTAG front end specification) and an
  arbiter reference (JTAG page, section 9) predict the command-port events;
  the C model's command-port entry steps on them. The arbiter reference also
  predicts the cross-transport ABORT (system page, section 3): a refused
  frame whose first complete byte is ABORT raises the external stop request
  in its byte cycle.
- Every sequencer pin but MISO and MISO_OE against the model (drain
  scenarios also leave out CAP_AVAIL: the model has no drain engine); the
  core's capture push and the push observation hook against the model's
  push; the time base's coarse, fine and prescaler and `host_load` on the
  time-load port against the model; TDO and TDO_OE against the JTAG
  reference; every TDO byte, and every MISO byte outside the drain
  scenarios, against the byte the model (or the refusal, 0xFF) offered.
- The bound checkers of `checkers.f`, `drain_checkers.f` and
  `jtag_checkers.f`.

| group | scenarios | what |
|---|---|---|
| drain (`tb_sys_drain.svh`) | `drain_b2b`, `drain_owner`, `drain_error`, `drain_abort`, `drain_clear_fifo`, `drain_full_ring` | programs over SPI (`SPI_GRID`); the drain engine writes the records to the AHB memory model; every model record appears once, in the ring (VALID, next sequence number) or in the host stream; owner switch while the host streams, ERROR with recovery, ABORT, CLEAR_FIFO, a full ring |
| JTAG (`tb_sys_jtag.svh`) | `jtag_basic`, `jtag_busy_abort`, `jtag_stream_rate`, `jtag_collisions`, `jtag_random` | every host command over JTAG; BUSY, ABORT in a DAC frame, flags, the STATUS instruction, TRST_N and Exit1-DR mid-frame; the streaming rate; collisions either way, same-cycle starts, an end and a start in one cycle; 2,000 random frames with SPI frames at random offsets. `jtag_basic`, `jtag_busy_abort` and `jtag_stream_rate` print the `MEASURE jtag_*` figures of the JTAG page, section 10 (`make jtag-latency`) |
| core hooks (`tb_sys_hooks.svh`) | `hooks_ext_stop`, `hooks_tload`, `hooks_mem_test` | the hooks of the sequencer specification, section 17, forced on the system top's hook wiring where a companion will drive them (tied off there today), the model following the same requests: stop pulses at random points of a program using every instruction kind and near the byte cycle of an SPI ABORT, a request held across a RUN and one while stopped; 300 time loads onto, before and past WAIT_TIME targets, in the cycle of every host LOAD_TIME (lost) and on prescaler wraps; memory test of either memory while stopped, with WRITE_WORD, READ_WORD, READ_STATUS and a STREAM frame during it and a RUN whose byte cycle falls zero to four cycles after the rise of its last bit around the test's end. Each requires its cases to have happened (stops and ABORTs, lost loads and LATE waits, refused and accepted RUNs) |
| HK limit monitor (`tb_sys_hkmon.svh`) | `hkmon_limits`, `hkmon_stop` | HK samples through a behavioral HK ADC crossing limits programmed over APB 0x1000; alarm, interrupt and stop pulse from an HK reference written from the HK monitor page, fed by the model's pushes; the safe state and STOPPED after a stop; a stop while idle |
| time sync (`tb_sys_tsync.svh`) | `tsync_track`, `tsync_jumps`, `tsync_load_lost`, `tsync_desync`, `tsync_same_cycle`, `tsync_falling` | pulses on `sync_i` at a short period programmed over APB 0x2000; WAIT_TIME, TSTAMP and SAMPLE across loads forward (LATE) and back; a host LOAD_TIME on the load edge (LOAD_LOST); desync; the same-cycle cases of the time-sync page; falling edges and a filter; the load and the interrupt and desync pins from a time-sync reference |
| memory BIST (`tb_sys_mbist.svh`) | `mbist_apb`, `mbist_busy_access`, `mbist_jtag`, `mbist_jtag_result`, `mbist_tie`, `mbist_run_after` | BIST over APB 0x3000 and over the JTAG MBIST instruction, results both ways; a start refused while running and in the cycle of an accepted RUN (`seq_busy_o`); RUN, WRITE_WORD and READ_WORD refused with BUSY during the test; the FIFO empty and UNWRITTEN at PC 0 afterwards; RUN in the first, second and third cycle after a test; a reload and a run; the test ports from a BIST reference |
| memory test flush (`tb_sys_mbist_flush.svh`) | `mbist_flush_drain_commits`, `mbist_flush_drain_xfer`, `mbist_flush_stream_owner`, `mbist_flush_stream_host` | a BIST start over APB (capture memory, solid background) that flushes taken capture records; the drain engine with a ring of 8 slots at 0x10000, IDLE_TIME 1000, an AHB slave with no wait state, no RETRY and the grant in the cycle of HBUSREQ; the first program SEL CH2; LOOP 6 { SAMPLE; WAIT 2 }; HALT. `drain_commits`: the start's access phase in cycle e+1, e+2 and e+3 after the edge e that ends the remainder's last data phase OKAY (found on the bus), so that four, three and two of the six commits are still to come in the first test-mode cycle; the ring keeps the six records. `drain_xfer`: the start after the remainder's first data phase and with its last data phase in the first test-mode cycle; the transaction runs to its end, void: RING_WR, WRITTEN and RING_LEVEL unchanged, SEQ six on. `stream_owner`: the host owns the FIFO and streams the six records; the start while the frame holds record 2 taken; CTRL.OWNER gives the FIFO to the drain engine during the test. `stream_host`: the same start with the owner left on the host, which reads on, once with SCK at 1.67 MHz (the frame's next record comes after the test) and once on the grid (during it). The host gets the records up to the held one, that one whole, then all-zero records. After each start (and the FIFO empty, BIST passed), capture through the drain engine (RING_RD := RING_WR; SEL CH3; LOOP 10 { SAMPLE; WAIT 7 }; HALT; the ten records in the ring with the next sequence numbers) and through the host (STREAM frames during and after the run); every record against the model's. While the host owns the FIFO and both FIFOs are empty or in step (after a test or a CLEAR_FIFO), CAP_AVAIL and every streamed MISO byte are compared with the model too. `+flush_only=N` runs only the scenario's N-th start |
| cross-transport ABORT (`tb_sys_xabort.svh`) | `xabort_jtag_in_spi`, `xabort_spi_in_jtag` | a running program; an SPI STREAM frame owns the port and a JTAG frame starts (or the reverse): with ABORT in its byte 1 nothing stops; with ABORT as its command byte the program stops on the edge after that byte cycle, state STOPPED, COLLISION set, the refused frame reads 0xFF; a refused ABORT while stopped changes nothing; RUN from STOPPED |

`hooks_mem_test` and the companion scenarios run with every bound checker,
the host controller's included, which allows for the refusals of memory test
(sequencer specification, sections 12 and 17); the model refuses RUN in the
two cycles after memory test, as section 17 says. A memory test is a flush
for the read side's checkers as a CLEAR_FIFO is (sections 8, 12 and 17):
the top checker's taken count is cleared by the FIFO's `flush`, and the host
controller's checker requires that a STREAM frame cut by a test neither
commits nor rewinds the record it held (`a_host_flush_no_commit`,
`a_host_flush_no_rewind`); the STREAM frames of `hooks_mem_test` that a test
cuts reach the first of them (fault demo D14, `tests/mutants/README.md`).

### Adding a scenario group

A companion block (HK limit monitor, time sync, memory BIST) adds its
scenarios in three steps:

1. A file `tb_sys_GROUP.svh` with a task per scenario and one dispatch task
   `run_GROUP(input string name, input bit listing, inout bit found)`: with
   `listing` it prints `SCENARIO NAME` for each of its scenarios, otherwise
   it runs the named one and sets `found` (leaving it clear for a name that
   is not its own). Scenario tasks use the bench's helpers: `spi` (the SPI
   host), the JTAG commands, `apb_read` / `apb_write` (16-bit system
   address), `wait_cycles`, `wait_not_running`, `fail`.
2. Two lines in `tb_sys_scenarios.svh`: its include and its call.
3. New ports of the system top go into the "design under test" section of
   `tb_sys.sv` only: a new input is
   tied off there (or driven by the group), a new output declared.

The core hooks reach the model through `hook_stop`, `hook_tload`,
`hook_tload_coarse`, `hook_tload_fine` and `hook_mem_test` of that
section, read from the system top's hook wiring: once a companion
drives a hook, the model follows the design's request and checks the core's
response on every cycle; the group checks the request itself against its own
reference (for example the time sync's load value and cycle).

### Build time

`tb_sys_jtag`, the former JTAG system bench, took about 8 minutes to build
(15 minutes on a loaded 8-core machine: 292 s of Verilator's own run, the rest
the C++ compile). `--stats` put 279 s of the 292 s in one pass, `gate`; a
bisection of the bench (its main process removed: front end 6 s) showed the
cost growing faster than linearly with the size of its one main process.
Verilator inlines a task at every call site, so that process held a copy of
the JTAG adapter's scan tasks (`tests/unit/tb_jtag_driver.sv`) for each of the
hundreds of scans it made, and the gate pass's work on one process grows
with the square of its size. `tb_sys` makes every scan in one server process
(`tb_sys_jtag_host.svh`; a scenario posts a request and waits), so each
adapter task has one call site, and its SPI host is a class, whose methods
are not inlined. The adapter's tasks could not be kept out of line with
`no_inline_task`, as they use the adapter's own variables. With all the
scenarios of both former system benches and more, `tb_sys` takes 92 to
143 s to build with `-j 2` on the same loaded machine: Verilator's own run
3.5 to 12.8 s (gate 2.6 s), the rest the C++ compile.

