/* Gate-level test stimulus of elver-seq: drives the C reference model at the
 * pins through one top-level case (program load over SPI, LOAD_TIME, RUN of
 * a program with SEL, LOOP, SAMPLE, DACW, CAL, TSTAMP, HALT, READ_STATUS and
 * a STREAM readback) and writes, per core clock edge, the stimulus and the
 * output pins the model expects after that edge. */
#include <stdio.h>
#include <stdlib.h>

#include "elver_model.h"

/* Specification defaults (section 4). */
enum { CONV_CYCLES = 16, DAC_FRAME_LEN = 16, DAC_DIV = 2, FINE_DIV = 750 };

/* SPI at clk/8: four cycles SCK low, four high; host timing of section 12. */
enum { SCK_HALF = 4, CS_SETUP = 4, CS_HOLD = 2, CS_IDLE = 8 };

enum {
  CMD_WRITE_WORD = 0x10,
  CMD_READ_WORD = 0x11,
  CMD_READ_STATUS = 0x20,
  CMD_RUN = 0x30,
  CMD_LOAD_TIME = 0x40,
  CMD_STREAM = 0x50
};

enum { REC_BYTES = 5, STREAM_RECORDS = 6, RESET_CYCLES = 4 };
enum { STATE_DONE = 2, TAG_TS_COARSE = 12, TAG_TS_FINE = 13 };
enum { SAMPLE_MASK = 0x3fff, NUM_CH = 8 };

/* The program (section 5 encodings). */
static const unsigned program[] = {
    0x400003, /* SEL CH3 */
    0xc30002, /* LOOP n = 2, end offset 3 */
    0x500000, /* SAMPLE */
    0x100002, /* WAIT 2 */
    0xa00000, /* ENDLOOP */
    0x60a5c3, /* DACW 0xA5C3 */
    0x900003, /* CAL on */
    0x400009, /* SEL HK1 */
    0x500000, /* SAMPLE */
    0x900001, /* TSTAMP */
    0x900002, /* CAL off */
    0x40000f, /* SEL none */
    0x900000, /* HALT */
};
static const int expected_tags[] = {3, 3, 9, TAG_TS_COARSE, TAG_TS_FINE};
enum { NUM_WORDS = sizeof program / sizeof program[0] };
enum { NUM_RECORDS = sizeof expected_tags / sizeof expected_tags[0] };

static FILE *trace;
static long cycle_count;
static int pins;      /* model output pins after the last edge */
static int sample_no; /* sample-clock rises seen: the ADC's conversion count */

/* Behavioral ADC: the enabled source drives a value of its own that changes
 * with every conversion; with no (or more than one) enable low the bus is
 * not driven and reads as zero. */
static int adc_bus(void) {
  int low = 0;
  int value = 0;
  for (int ch = 0; ch < NUM_CH; ch++) {
    if (!((pins >> (ELVER_PIN_OEB_CH_LSB + ch)) & 1)) {
      low++;
      value = 0x0100 * (ch + 1) + 7 * sample_no;
    }
  }
  if (!((pins >> ELVER_PIN_OEB_HK) & 1)) {
    low++;
    value = 0x2a00 + 0x40 * ((pins >> ELVER_PIN_HK_SEL_LSB) & 3) + 5 * sample_no;
  }
  return low == 1 ? (value & SAMPLE_MASK) : 0;
}

/* One clock edge: the inputs sampled on it and the pins expected after it. */
static void cycle(int rst_n, int sck, int cs_n, int mosi) {
  int trig = 0;
  int adc = adc_bus();
  int before = pins;
  pins = elver_model_step(rst_n, sck, cs_n, mosi, trig, adc);
  if (!((before >> ELVER_PIN_SMPCLK) & 1) && ((pins >> ELVER_PIN_SMPCLK) & 1)) {
    sample_no++;
  }
  fprintf(trace, "%x %x %x %x %x %04x %06x\n", rst_n, sck, cs_n, mosi, trig, adc, pins);
  cycle_count++;
}

static void idle(int count) {
  for (int i = 0; i < count; i++) {
    cycle(1, 0, 1, 0);
  }
}

/* One CS-low frame; the bytes MISO returned (sampled at each SCK rise) go
 * to miso_bytes when it is not NULL. */
static void frame(const unsigned char *mosi_bytes, int count, unsigned char *miso_bytes) {
  for (int i = 0; i < CS_SETUP; i++) {
    cycle(1, 0, 0, 0);
  }
  for (int byte = 0; byte < count; byte++) {
    int received = 0;
    for (int bit = 7; bit >= 0; bit--) {
      int mosi = (mosi_bytes[byte] >> bit) & 1;
      for (int i = 0; i < SCK_HALF; i++) {
        cycle(1, 0, 0, mosi);
      }
      received = (received << 1) | ((pins >> ELVER_PIN_MISO) & 1);
      for (int i = 0; i < SCK_HALF; i++) {
        cycle(1, 1, 0, mosi);
      }
    }
    if (miso_bytes) {
      miso_bytes[byte] = (unsigned char)received;
    }
  }
  for (int i = 0; i < CS_HOLD; i++) {
    cycle(1, 0, 0, 0);
  }
  idle(CS_IDLE);
}

static void fail(const char *what) {
  fprintf(stderr, "gls_trace: %s\n", what);
  exit(1);
}

int main(int argc, char **argv) {
  if (argc != 2) {
    fprintf(stderr, "usage: gls_trace TRACE_FILE\n");
    return 2;
  }
  trace = fopen(argv[1], "w");
  if (!trace) {
    perror(argv[1]);
    return 1;
  }
  elver_model_init(CONV_CYCLES, DAC_FRAME_LEN, DAC_DIV, FINE_DIV);
  pins = 0;

  for (int i = 0; i < RESET_CYCLES; i++) {
    cycle(0, 0, 1, 0);
  }
  idle(CS_IDLE);

  for (int addr = 0; addr < NUM_WORDS; addr++) {
    unsigned word = program[addr];
    unsigned char bytes[] = {CMD_WRITE_WORD, (unsigned char)addr, (unsigned char)(word >> 16),
                             (unsigned char)(word >> 8), (unsigned char)word};
    frame(bytes, sizeof bytes, NULL);
  }

  /* A program word read back through the program RAM's read port. */
  unsigned char read_word[] = {CMD_READ_WORD, 5, 0, 0, 0, 0};
  unsigned char read_back[sizeof read_word];
  frame(read_word, sizeof read_word, read_back);
  unsigned word5 = (read_back[3] << 16) | (read_back[4] << 8) | read_back[5];
  if (word5 != program[5]) {
    fail("READ_WORD 5 does not return the written word");
  }

  unsigned char load_time[] = {CMD_LOAD_TIME, 0x12, 0x34, 0x56, 0x78, 0x12, 0x34};
  frame(load_time, sizeof load_time, NULL);

  unsigned char run[] = {CMD_RUN};
  frame(run, sizeof run, NULL);
  long run_start = cycle_count;
  while ((pins >> ELVER_PIN_RUNNING) & 1 || cycle_count - run_start < 8) {
    if (cycle_count - run_start > 2000) {
      fail("the program does not halt");
    }
    idle(1);
  }
  idle(CS_IDLE);

  unsigned char status[2 + 10] = {CMD_READ_STATUS};
  unsigned char status_back[sizeof status];
  frame(status, sizeof status, status_back);
  if (status_back[2] != STATE_DONE || status_back[3] != 0 || status_back[6] != NUM_RECORDS) {
    fail("status after the run is not DONE, no error, five records");
  }

  unsigned char stream[2 + REC_BYTES * STREAM_RECORDS] = {CMD_STREAM};
  unsigned char records[sizeof stream];
  frame(stream, sizeof stream, records);
  for (int rec = 0; rec < STREAM_RECORDS; rec++) {
    const unsigned char *first = &records[2 + REC_BYTES * rec];
    int tag = first[0] >> 4;
    int valid = (first[0] >> 3) & 1;
    if (rec < NUM_RECORDS ? (!valid || tag != expected_tags[rec]) : valid) {
      fail("streamed records are not the five the program captures");
    }
    printf("record %d: %02x %02x %02x %02x %02x\n", rec, first[0], first[1], first[2], first[3],
           first[4]);
  }
  idle(2 * CS_IDLE);

  fclose(trace);
  printf("gls_trace: %ld cycles\n", cycle_count);
  return 0;
}
