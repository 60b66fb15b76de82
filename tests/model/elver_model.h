/* C reference model of elver-seq, written from the specification and
 * stepped once per core clock edge through DPI-C, either at the SPI pins or
 * at the byte-stream command port of the host controller. */
#ifndef ELVER_MODEL_H
#define ELVER_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Bit positions of the packed output pins returned by the step functions. */
enum {
  ELVER_PIN_OEB_CH_LSB = 0,  /* [7:0] adc_oeb_ch_no */
  ELVER_PIN_OEB_HK = 8,      /* adc_oeb_hk_no */
  ELVER_PIN_HK_SEL_LSB = 9,  /* [10:9] adc_hk_sel_o */
  ELVER_PIN_SMPCLK = 11,     /* adc_smpclk_o */
  ELVER_PIN_DAC_SDO = 12,
  ELVER_PIN_DAC_SCK = 13,
  ELVER_PIN_DAC_SYNC_N = 14,
  ELVER_PIN_DAC_CAL_EN = 15,
  ELVER_PIN_MISO = 16,
  ELVER_PIN_MISO_OE = 17,
  ELVER_PIN_RUNNING = 18,
  ELVER_PIN_ERROR = 19,
  ELVER_PIN_FAIL = 20,
  ELVER_PIN_CAP_AVAIL = 21,
  ELVER_PIN_COUNT = 22
};

/* Forget all state and take the parameters of the design under test
 * (specification, section 4 "Parameters"): CONV_CYCLES 4 .. 64 and even,
 * DAC_FRAME_LEN 8 .. 20, DAC_DIV 2 .. 16 and even, FINE_DIV 2 .. 1024. A value
 * outside its range aborts the program with a message on stderr. The
 * defaults are elver_model_init(16, 16, 2, 750). The model's outputs are
 * meaningful from the first step with rst_n = 0 on. */
void elver_model_init(int conv_cycles, int dac_frame_len, int dac_div, int fine_div);

/* One rising edge of clk_i, stimulus at the pins. The inputs are the values
 * the design samples on this edge. Returns the output pins as they are after
 * the edge (during the cycle that follows it), packed as above. The SPI layer
 * of the model never raises `refused`: COLLISION stays clear. */
int elver_model_step(int rst_n, int spi_sck, int spi_cs_n, int spi_mosi,
                     int trig, int adc_data);

/* One rising edge of clk_i, stimulus at the command port (elver_cmd_if,
 * specification section 12): the SPI layer is bypassed and its state is
 * not used. Timing contract:
 *  - frame_start, tx_load, rx_valid, rx_byte, frame_end, frame_error and
 *    refused are the values of the command-port signals in the cycle before
 *    this edge; the host controller acts on them on this edge (a command
 *    acts in the cycle of its rx_valid, its effect appears in the pins
 *    returned by this call). rst_n, trig and adc_data are sampled on this
 *    edge, as in elver_model_step.
 *  - A front end that raises tx_load in that cycle takes the byte that
 *    elver_model_tx_byte() returned after the previous step; the take and
 *    commit of a streamed record happen on this edge.
 *  - Within one cycle the events are handled in the order rx_valid, then
 *    frame_end / frame_error (a command completed by its last byte in the
 *    cycle of the frame end still acts), then frame_start.
 *  - refused sets the sticky COLLISION flag (status byte 3 bit 7, summary
 *    bit 0) on this edge; CLEAR_FLAGS clears it, and a refused in the cycle
 *    of a CLEAR_FLAGS leaves it set.
 *  - Returns the packed pins as elver_model_step does, with MISO and
 *    MISO_OE 0.
 * Relation to the SPI entry: an SPI pin change sampled on edge s is a
 * command-port event in the cycle after edge s + 1 (two-flop synchronizer),
 * so it is passed to the step of edge s + 2; the byte cycle (rx_valid) of a
 * byte whose eighth SCK rise is sampled on edge r is passed to the step of
 * edge r + 3. Driven so, both entries give the same sequencer pins, pushes
 * and status on every edge. */
int elver_model_step_cmd(int rst_n, int frame_start, int tx_load, int rx_valid, int rx_byte,
                         int frame_end, int frame_error, int refused, int trig, int adc_data);

/* Companion hooks of the core (specification, section 17), the values of the
 * cycle before the next edge, used by every later step (either entry) until
 * the next call; all 0 after elver_model_init, which is the tie-off of
 * elver_top. Call it before the step of the edge that follows the cycle:
 *  - ext_stop: the external stop request. High in a cycle in which the state
 *    is RUNNING: stopped as by an ABORT decoded in that cycle (safe state on
 *    the edge, state STOPPED = 5, the TSTAMP pair rule); an ABORT decoded in
 *    the same cycle wins (ABORTED). No effect while not running.
 *  - tload, tload_coarse, tload_fine: the time-load port's one-cycle load.
 *    On the edge coarse and fine take the value and the prescaler restarts,
 *    unless a host LOAD_TIME acts in the same cycle (it wins; the port load
 *    is lost, see elver_model_host_load); either load wins over the tick. A
 *    port load that jumps the fine time past the target of a WAIT_TIME in X
 *    ends the wait in the cycle after the edge and sets LATE on the next.
 *  - mem_test: memory test (either memory's test_mode high). RUN,
 *    WRITE_WORD and READ_WORD are refused with BUSY, RUN also in the two
 *    cycles after memory test; the FIFO is cleared on every such edge as by
 *    a CLEAR_FIFO (OVERFLOW and the dropped count kept, a push discarded);
 *    every program word counts as unwritten afterwards. A STREAM frame open
 *    across the test: the record it has taken is flushed, neither committed
 *    nor rewound later, and a take in a test cycle holds nothing; the record
 *    already latched is still sent whole, and each later record is the head
 *    at its first byte, or all zero (section 12, "Streaming").
 * The model has no drain engine and no owner switch (section 8): the host
 * streamer always owns the FIFO, as in elver_top. With a drain engine on the
 * read side, the model's streamed records, level and cap_avail do not
 * describe the design. */
void elver_model_set_hooks(int ext_stop, int tload, int tload_coarse, int tload_fine,
                           int mem_test);

/* The byte the host controller presents on tx_byte in the cycle after the
 * last step (either entry), i.e. what a front end takes at a tx_load in that
 * cycle. A function of the registers only: calling it changes nothing. */
int elver_model_tx_byte(void);

/* The capture push requested during the cycle that follows the last step:
 * returns 1 and fills tag, payload and pair flags when the sequencer pushes a
 * record in that cycle (whether or not the FIFO accepts it), else 0.
 * pair is 0 for a single record, 1 for a TSTAMP coarse record, 2 for its
 * fine record. */
int elver_model_push(int *tag, int *payload, int *pair);

/* Observability for diagnostics and test checks, values during the cycle
 * that follows the last step. */
int elver_model_state(void);      /* run state code */
int elver_model_err_code(void);
int elver_model_err_pc(void);
int elver_model_fifo_level(void);
int elver_model_flags(void);      /* status byte 3 layout */
/* The time base's registers during the cycle that follows the last step:
 * the coarse (as a 32-bit pattern), fine and prescaler values of the
 * time-load port (tload.coarse, tload.fine, tload.presc). */
int elver_model_coarse(void);
int elver_model_fine(void);
int elver_model_presc(void);
/* tload.host_load of the cycle before the last edge: 1 when a host LOAD_TIME
 * acted in that cycle, so that a time-load port load of the same cycle was
 * lost. A bench compares it with the signal sampled just before that edge. */
int elver_model_host_load(void);

#ifdef __cplusplus
}
#endif

#endif
