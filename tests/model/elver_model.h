/* C reference model of elver-seq, written from the specification and
 * stepped once per core clock edge through DPI-C. */
#ifndef ELVER_MODEL_H
#define ELVER_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Bit positions of the packed output pins returned by elver_model_step. */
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

/* Forget all state. The model's outputs are meaningful from the first step
 * with rst_n = 0 on. */
void elver_model_init(void);

/* One rising edge of clk_i. The inputs are the values the design samples on
 * this edge. Returns the output pins as they are after the edge (during the
 * cycle that follows it), packed as above. */
int elver_model_step(int rst_n, int spi_sck, int spi_cs_n, int spi_mosi,
                     int trig, int adc_data);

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

#ifdef __cplusplus
}
#endif

#endif
