# Test case files

Each `*.case` file in this folder is one directed top-level test: a list of
stimulus lines that the testbench (`tests/tb/`) executes in order. Every
output pin is compared with the C reference model on every cycle whatever the
case does; the `expect_*` lines add checks written from the specification.

Lines are executed one after the other. A host command line runs one whole
SPI frame and returns when CS_n is high again; the sequencer runs
concurrently. Numbers are decimal or 0x-prefixed hexadecimal. `#` starts a
comment.

| line | action |
|---|---|
| `reset [N]` | hold rst_ni low for N cycles (default 4) |
| `idle N` | let N core cycles pass |
| `spi_period NS` | SCK period in ns for following frames (default 81.380, clk/4) |
| `spi_phase NS` | delay before a frame's CS_n fall, added to the frame start |
| `nop` / `read_id` / `run` / `abort` / `clear_flags` / `clear_fifo` | single-command frames |
| `write ADDR WORD` | WRITE_WORD frame |
| `prog ADDR WORD [WORD ...]` | WRITE_WORD frames for consecutive addresses |
| `read_word ADDR` | READ_WORD frame |
| `status` | READ_STATUS frame; the bytes are kept for `expect_*` |
| `time` | READ_TIME frame |
| `load_time COARSE FINE` | LOAD_TIME frame |
| `stream N` | STREAM frame of N records |
| `frame BYTE [BYTE ...] [bits=N]` | raw frame, cut after N bits when given |
| `trig LEVEL` | set trig_i |
| `trig_pulse DELAY WIDTH` | in the background: after DELAY cycles raise trig_i for WIDTH cycles |
| `wait_stop MAX` | wait until running_o is low, failing after MAX cycles |
| `expect_state S` | last `status`: state code |
| `expect_err CODE PC` | last `status`: error code and error PC |
| `expect_flags MASK VALUE` | last `status`: (byte 3 & MASK) == VALUE |
| `expect_level N` | last `status`: FIFO level |
| `expect_dac_words N` | the behavioral DAC has received N complete frames |
| `measure NAME` | record a latency measurement, see the testbench README |
| `end` | end of the case (optional) |
