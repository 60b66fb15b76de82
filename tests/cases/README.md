# Test case files

Each `*.case` file in this folder is one directed top-level test: a list of
stimulus lines that the testbench (`tests/tb/`) executes in order. Every
output pin is compared with the C reference model on every cycle whatever the
case does; the `expect_*` lines add checks written from the specification.

Lines are executed one after the other. A host command line runs one whole
SPI frame and returns when CS_n is high again; the sequencer runs
concurrently. Numbers are decimal or 0x-prefixed hexadecimal. `#` starts a
comment.

Every case starts from a reset of the design and the model (rst_ni low for 4
cycles); the SPI settings, the watchdog and the expected bad-frame count
return to their defaults. A line that does not parse, a missing argument or
an unknown keyword fails the case.

| line | action |
|---|---|
| `reset [N]` | hold rst_ni low for N cycles (default 4) |
| `idle N` | let N core cycles pass |
| `spi_period NS` | SCK period in ns for following frames (default 81.380, clk/4); less than 4 core cycles fails the case |
| `spi_phase NS` | delay before a frame's CS_n fall, added to the frame start |
| `nop` / `read_id` / `run` / `abort` / `clear_flags` / `clear_fifo` | single-command frames |
| `write ADDR WORD` | WRITE_WORD frame |
| `prog ADDR WORD [WORD ...]` | WRITE_WORD frames for consecutive addresses |
| `read_word ADDR` | READ_WORD frame |
| `status` | READ_STATUS frame; the bytes are kept for `expect_*` |
| `time` | READ_TIME frame |
| `load_time COARSE FINE` | LOAD_TIME frame |
| `stream N` | STREAM frame of N records |
| `frame BYTE [BYTE ...] [bits=N]` | raw frame, cut after N bits when given; `bits=0` is CS_n low with no SCK pulse |
| `trig LEVEL` | set trig_i |
| `trig_pulse DELAY WIDTH` | in the background: after DELAY cycles raise trig_i for WIDTH cycles |
| `wait_stop MAX` | wait until running_o is low, failing after MAX cycles |
| `expect_state S` | last `status`: state code |
| `expect_err CODE PC` | last `status`: error code and error PC |
| `expect_flags MASK VALUE` | last `status`: (byte 3 & MASK) == VALUE |
| `expect_level N` | last `status`: FIFO level |
| `expect_dac_words N` | the behavioral DAC has received N complete frames |
| `measure NAME REF PINS MAX` | latency measurement, see below |
| `end` | end of the case (optional) |

Further lines:

| line | action |
|---|---|
| `watchdog N` | fail the case when it is still busy N cycles after its reset (default 2,000,000) |
| `seed N` | reseed the bench's random source (ADC values) |
| `expect_dropped N` | last `status`: dropped count (bytes 5, 6) |
| `expect_fail_count N` | last `status`: fail count (bytes 7, 8) |
| `expect_first_fail VALID PC` | last `status`: byte 9, first fail recorded and first-fail PC |
| `expect_status BYTE MASK VALUE` | last `status`: (byte BYTE & MASK) == VALUE |
| `expect_summary MASK VALUE` | last frame: (MISO byte 0, the status summary, & MASK) == VALUE |
| `expect_rx INDEX VALUE` | last frame: MISO byte INDEX (0 to 7) |
| `expect_word WORD` | last `read_word`: the 24-bit word in MISO bytes 3 to 5 |
| `expect_time COARSE FINE_MIN FINE_MAX` | last `time`: coarse equal, fine within the range |
| `expect_records N` | last `stream`: N records with VALID set |
| `expect_record I TAG FLAGS [MASK PAYLOAD]` | last `stream`: record I has tag TAG, flag nibble FLAGS (bits 35:32) and (payload & MASK) == PAYLOAD |
| `expect_samples` | last `stream`: each valid sample record, in order, carries the source and value that the behavioral ADC drove at its next unchecked capture edge of the case (for cases without `nocap` SAMPLEs and without drops) |
| `expect_rate MIN` | last `stream`: valid records per second, from the first to the last valid record, at least MIN |
| `expect_dac_word I WORD` | the behavioral DAC's word I of this case |
| `expect_dac_bad N` | the behavioral DAC has seen N frames that were not DAC_FRAME_LEN bits; the case fails at its end if more were seen than the last such line allowed (default 0) |
| `expect_dac_bad_max N` | the behavioral DAC has seen at most N frames that were not DAC_FRAME_LEN bits, and the case fails at its end if more were seen; for a stop at a random time, which may or may not cut a frame (the last `expect_dac_bad` or `expect_dac_bad_max` line sets the end-of-case limit) |

`measure NAME REF PINS MAX` arms one latency measurement. It starts at the
next reference event REF: `run` or `abort` (the last SCK rising edge of that
command byte), `trig` (trig_i rising) or `reset` (rst_ni falling). It ends on
the first clock edge that changes one of PINS: `oe` (the nine enables),
`hksel`, `smpclk`, `sync`, `calen`, `running`, `error`, `front` (every
front-end pin), `action` (front-end pins and error_o), or, for `safe`, on the
first edge after which the pins are in the safe state. The bench prints
`MEASURE NAME edges=E ns=T max=MAX` and fails the case when E > MAX, when the
pins are already safe at a `safe` reference, when the measurement is re-armed
before it completes, or when it has not completed by the end of the case.

## Other parameter sets

`tests/run_tests.py` also runs these cases on benches built at two other
parameter sets (`PARAM_SETS` there). A case whose expectations are written
for the default timing (cycle-aimed stops, 16-bit DAC words, fine times at 750
cycles a tick) is not run at a set; `EXCLUDED_AT_SETS` in the runner lists
each such case, its sets and the reason, and the runner prints the list; a
new case of that kind goes on the list, else it fails at the other sets.
Cases whose expectations hold at any parameters (host commands, errors,
flags, the `spi_no_byte` and `spi_part_byte` frames) run at every set.
