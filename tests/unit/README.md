# Unit benches

Each bench is `NAME.f` (sources, one path per line from the repository root;
a line `-f LIST` reads another file list in its place) and `NAME.sv` with top
module `NAME`. `make test` builds each with Verilator
(`--assert`, random initial state) and runs it; a bench passes when it exits 0
and prints `PASS NAME`. A mismatch prints `FAIL NAME:` with the cycle and the
signal and stops the run; a cycle watchdog fails a hung bench. Stimulus comes
from `$urandom` on a fixed seed per bench, so every run is the same.
`tb_unit_shell.sv` (no `.f` of its own, so not a bench) holds the clock,
completion and watchdog of the benches that run two environments side by
side (`tb_adc_port`, `tb_dac_ser`, `tb_timebase`), and the watchdog of the
system-top bench `tb_sys` (`tests/tb/`).

Expected values come from references written in each bench from the
elver-seq specification, never from the design.

## Peripheral and SPI benches

| bench | unit | parameters run | checked every cycle |
|---|---|---|---|
| `tb_adc_port` | `elver_adc_port` | CONV_CYCLES 16 and 4 | nine OEs, HK_SEL, sample clock, `cur_src`, `sample_valid`, `sample_data`; never two OEs low |
| `tb_dac_ser` | `elver_dac_ser` | DAC_DIV 2 / DAC_FRAME_LEN 16, DAC_DIV 4 / DAC_FRAME_LEN 20 | SYNC, SCK, SDO, `busy` |
| `tb_timebase` | `elver_timebase` | FINE_DIV 750 and 3 | prescaler, fine, coarse |
| `tb_spi_slave` | `elver_spi_slave` | -- | `elver_cmd_if` outputs, MISO, MISO OE |

`tb_adc_port` drives requests the way the execute stage issues them, one
instruction at a time: SEL for one cycle, SAMPLE for CONV_CYCLES + 1, HALT,
gaps, and stops and resets at random points, with stops placed on purpose
right behind a SEL and one edge before, on and after the capture edge. The
ADC bus takes a new value every cycle, so a capture one edge early or late
shows. The reference follows "Instruction timing" (SEL, SAMPLE) and "ADC
port": break-before-make, a different-source SEL overriding a pending enable,
same-source SEL changing nothing, HK to HK through a released enable, the
safe state overriding everything, capture on E + CONV_CYCLES and
`sample_valid` only in that cycle. The capture register is expected to hold
its last sample in every later cycle; it is not checked between reset and
the first capture, as its reset value is not specified.

`tb_dac_ser` runs DACW frames back to back at the DACW period
((DAC_FRAME_LEN + 2) * DAC_DIV cycles), with gaps, and stops at every point of
a frame and of the gap after it. The waveform reference follows
"Instruction timing" (DACW) and "DAC serializer". A behavioral SPI mode-1 DAC
(data taken on SCK's falling edge while SYNC is low, word delivered on SYNC's
rise) must recover every complete word and see every frame cut by a stop as
short. A stop after the last SCK falling edge leaves a complete word at the
DAC; a stop on the edge of the last falling edge raises SYNC together with
it, and that frame's word is not judged.

`tb_timebase` checks the prescaler, the fine carry into coarse, the fine
wrap (from reset without any load at FINE_DIV 3, and after loads near
0xFFFF), the coarse wrap after a load of 0xFFFFFFFF, a load taking effect on
the next edge with the prescaler restarted, and loads in the cycle a tick is
due (the load wins), as in "Time base".

`tb_spi_slave` has an SPI mode-0 host whose edges fall off the core clock
grid at a random phase: SCK at clk/4 with every host timing at its minimum
(CS setup 4 cycles, SCK high and low 2, hold 1, CS high 4) for the first
100 frames, then with random jitter or slowly. Frames have 0 to 6 bytes, a
third of them released mid-byte; between frames SCK sometimes toggles with
CS_n high, which must have no effect. A stub host controller presents a new
`tx_byte` every cycle. The reference models the two-flop synchronizers and
the detected edges of "Host command port" (section "SPI") and the
`elver_cmd_if` timing: `frame_start` and the first `tx_load` in the cycle of
the detected CS_n fall, `tx_load` at each eighth detected rise, `rx_valid`
and `rx_byte` in the byte cycle, `frame_end` at a byte boundary and
`frame_error` mid-byte in the cycle of the detected CS_n rise, MISO and its
OE rising on the edge after the detected fall and falling on the edge after
the detected rise. At the host, the bytes received must equal the bytes sent,
the MISO bits sampled at each SCK rise must equal the `tx_byte` values taken
at the `tx_load`s, MSB first, and MISO must have been stable for at least one
core cycle at each sample. An SCK rise in the cycle of the CS_n fall (CS
setup broken, undefined for the host) is not driven.

Not covered here: reset of `elver_spi_slave` in the middle of a frame, SCK
faster than clk/4, and CONV_CYCLES, DAC_DIV or DAC_FRAME_LEN values other
than those listed.

## Sequencer fetch and capture FIFO benches

| bench | unit | parameters run | checked every cycle |
|---|---|---|---|
| `tb_seq_fetch` | `elver_seq_fetch` | defaults | `valid` and the D word (`op`, `field`, `pc`, `err`), `rd_valid`, `rd_data` |
| `tb_cap_fifo` | `elver_cap_fifo` | defaults (CAP_DEPTH 64) | `head_valid`, `head_record`, `level`, `overflow`, `dropped_count`, `cap_avail_o` |

`tb_seq_fetch` loads programs through `elver_prog_if` with one-cycle writes,
1 to 12 idle cycles apart, in address order or shuffled, reads words back,
then runs them with a stub execute stage: in a first pass it takes the D word
in every cycle, in a second it holds 0 to 3 cycles between words. The stub
flushes instead of taking a HALT or a word carrying an error, and aborts
(flush at a random point) some runs; a run is sometimes started again in
the first cycle RUN would be accepted after the stop. The reference is an
interpreter of "Instruction set", "Zero-overhead loops" and "Predecode
errors, run and stop": fetch order with the two-entry loop stack, ENDLOOP
folding at either level, LOOP-0 and empty-body skips compared with the outer
end, CMPW / CMPW_HI pairing in fetch order, the ENDLOOP map (only the exact
word `0xA00000` written since reset), and the error priority PC_OVERFLOW,
UNWRITTEN, ILLEGAL, STRUCT, LOOP_DEPTH. The `op` and `field` of a word that
carries an error are not specified and not compared. Timing checked:
`valid` in every cycle of a run (no fetch bubble), word 0 in D two cycles
after a flush and from the fourth cycle after a program write, a read
answered within four cycles with 0 for an unwritten word. The specification
gives no figure for the idle prefetch after a read answer or after reset;
the bench allows eight cycles after the read request and four after reset.
Directed programs cover every reserved bit of every instruction, the illegal
SEL sources and CTRL operations, each structure and depth error with its
priority, PC_OVERFLOW after the last word, after a loop and after a skip,
counts 0, 1, 65535 and a 300 x 200 nest; random programs (a structured
generator with mutations, a third of them after a reset) cover the rest.
The bench fails if a construct or an error code was never reached.

`tb_cap_fifo` drives the push side the way the execute stage does (one push
a cycle, a TSTAMP pair as a coarse push followed by its fine push) and a
reader that keeps the read rules: take only with `head_valid`, commit only a
taken record, take and commit together as the streamer does, rewind and
clear alone. The reference follows "Capture records and FIFO": acceptance
at level - c < CAP_DEPTH, a pair decided at its coarse push with
level - c <= CAP_DEPTH - 2 and dropped whole (+2 in the coarse cycle) even
if space frees before the fine push, sticky OVERFLOW and a saturating
dropped count (driven to 0xFFFF by single drops and by a pair drop), DROPPED
on the next accepted record (the coarse one of a pair), a record takeable
from the second cycle after its push, clear discarding the same-cycle push
and the pending DROPPED mark, a clear in the coarse or the fine cycle of a
pair, and the host rule that a flag clear and an event in the same cycle
leave the event counted. The level counts a record from the edge after its
push. Directed sequences are followed by 1,000,000 random cycles in
segments of different push, pair, take, commit, rewind and clear rates,
with resets in operation; the bench fails if a directed condition was never
reached.

Not covered here: program writes in consecutive cycles and program access
while running (the host controller cannot produce them), flush and issue in
the same cycle, a FIFO rewind or clear in the same cycle as a take or a
commit, and parameters other than the defaults.

## Companion block benches

Written from the companion pages (`doc/drain.rst`, `doc/jtag.rst`,
`doc/hkmon.rst`, `doc/tsync.rst`, `doc/mbist.rst`, `doc/system.rst`) and the
sequencer specification's section 17, never from the RTL. The system top `elver_sys_top` has its
own bench, `tb_sys` in `tests/tb/` (`tests/tb/README.md`), one build with a
scenario per run; the runner reports each scenario as `tb_sys:NAME` after
the unit benches.

| bench | design | checked |
|---|---|---|
| `tb_capr_switch` | `elver_capr_switch` | both readers' views and the FIFO-side handshakes every cycle against a reference of the owner-switch rule (specification, section 8), 300,000 random cycles with resets |
| `tb_drain` | `elver_drain_top` | a cycle reference of collection, transactions, the AHB master, registers and interrupts, every output every cycle; a capture FIFO model, an AHB slave memory with 0 to 4 wait states, RETRY, SPLIT and ERROR, an arbiter with grant delay and removal, an APB driver; every word in memory for order, sequence number, gaps and duplicates; directed tests of the page's timing diagrams, ring full, flushes, FIFO clears, reset in a burst, an ERR_CLR in an ERROR's end cycle and EN = 0 in a flush's completion cycle; resets in operation aimed at arbitration, mid-burst, both cycles of a two-cycle response and a pending flush, and random ones, with the reference restarted; `+rate_only` gives the throughput figures of `make drain-rate` |
| `tb_jtag` | `elver_jtag_top` (two IDCODE values) | an adapter model with random TCK phase and duty at and above the page's minimums, TRST_N and reset in mid-scan, against a cycle reference of the TAP: TDO, TDO_OE, TAP state and every command-port event every cycle; all 32 TAP transitions and every frame end kind required |
| `tb_jtag_arb` | `elver_cmd_arb` | the core port, each front end's byte and the cross-transport ABORT (`abort_o`) every cycle against a reference of the arbiter rules (system page, section 3), 600,000 cycles of random and aimed frames and directed ABORTs either way |
| `tb_hkmon` | `elver_hkmon_top` | a reference written from the HK monitor page: `alarm_o`, `irq_o`, `stop_o`, PREADY, PSLVERR and PRDATA every cycle; random HK streams near the limits in both formats, persistence 1 and 16 and a run one short, hysteresis re-arm, saturating counters, the same-cycle rules, reset in operation; 33 required events |
| `tb_tsync` | `elver_tsync_top` with a real `elver_timebase`, and with time inputs driven by the bench | a reference written from the time-sync page: every output and register read on the page's cycle; random pulse trains inside and outside the window, glitches at the filter length, both edges, missed windows, one-shot and continuous mode, desync, drift extremes, host loads on the load edge and the request cycle; 41 required cases |
| `tb_mbist` | `elver_mbist_top` with two fault-model memories (`mbist_faulty_ram.sv`, a bench model in place of the wrapper) | a reference running March C- over a software copy of the faulty memory: stuck-at, transition, coupling, address-decoder and retention faults at random addresses and bits, first fail, fail bits and count as predicted; fault-free runs at every background; stop on fail, run to end, refusals, APB, resets in a test |
| `tb_ram_test_port` | `elver_ram_1r1w` at 64 x 24, 64 x 40 and 8 x 40, and `elver_core` | the test port against an array model; the rules of section 17 on the core: padding, FIFO held empty with OVERFLOW kept, BUSY refusals, RUN refused in the two cycles after a test, every word unwritten afterwards |
| `tb_apb_dec` | `elver_apb_dec` | a reference written from the system page, section 5: four slave models with 0 to 4 wait states and random responses off their turn, absent and unmapped regions answered by the decoder, back-to-back transfers, resets in setup and access phases |

The protocol checkers of the AHB master and APB slaves
(`rtl/checkers/drain_checkers.f`, `hkmon_checkers.f`, `tsync_checkers.f`,
`mbist_checkers.f`), of the TAP and command-port handshake
(`rtl/checkers/jtag_checkers.f`) and of the system top
(`rtl/checkers/sys_checkers.f`) are bound in these benches where their
design is, and all of them in `tb_sys`.

