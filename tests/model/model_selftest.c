/* Stand-alone check of the reference model: bit-banged SPI frames at
 * SCK = clk/4 and cycle-exact expectations worked out by hand from the
 * specification. Exits non-zero on any failure. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "elver_model.h"

#define TRACE_MAX (1L << 20)
#define PUSH_MAX 4096

/* pins during cycle k (after edge k) */
static int g_trace[TRACE_MAX];
static long g_cyc;
static int g_rst = 1, g_sck, g_cs = 1, g_mosi, g_trig, g_adc;

typedef struct {
  long cyc;
  int tag, payload, pair;
} push_t;
static push_t g_push[PUSH_MAX];
static int g_npush;

/* steps of the last frame: CS_n fall, every SCK rise, CS_n rise */
static long g_cs_fall, g_cs_rise, g_rise[8192];

static int g_pass, g_fail;

static void check(int ok, const char *what) {
  if (ok) {
    g_pass++;
  } else {
    g_fail++;
    printf("FAIL: %s\n", what);
  }
}

static void check_eq(long got, long exp, const char *what) {
  if (got == exp) {
    g_pass++;
  } else {
    g_fail++;
    printf("FAIL: %s: got 0x%lx, expected 0x%lx\n", what, got, exp);
  }
}

static void tick(void) {
  int tag, payload, pair;
  if (g_cyc >= TRACE_MAX) {
    printf("FAIL: trace buffer full\n");
    exit(2);
  }
  g_trace[g_cyc] = elver_model_step(g_rst, g_sck, g_cs, g_mosi, g_trig, g_adc);
  if (elver_model_push(&tag, &payload, &pair) && g_npush < PUSH_MAX) {
    g_push[g_npush].cyc = g_cyc;
    g_push[g_npush].tag = tag;
    g_push[g_npush].payload = payload;
    g_push[g_npush].pair = pair;
    g_npush++;
  }
  g_cyc++;
}

static void idle(long n) {
  while (n-- > 0) tick();
}

static int pin(long k, int bit) {
  if (k < 0 || k >= g_cyc) {
    printf("FAIL: check reads cycle %ld, not simulated yet\n", k);
    exit(2);
  }
  return (g_trace[k] >> bit) & 1;
}
static int oeb_ch(long k) { return pin(k, 0) | pin(k, 1) << 1 | pin(k, 2) << 2 | pin(k, 3) << 3 | pin(k, 4) << 4 | pin(k, 5) << 5 | pin(k, 6) << 6 | pin(k, 7) << 7; }
static int oeb_hk(long k) { return pin(k, ELVER_PIN_OEB_HK); }
static int hk_sel(long k) { return pin(k, ELVER_PIN_HK_SEL_LSB) | pin(k, ELVER_PIN_HK_SEL_LSB + 1) << 1; }

static void reset(void) {
  g_rst = 0;
  g_sck = 0;
  g_cs = 1;
  g_mosi = 0;
  g_trig = 0;
  idle(4);
  g_rst = 1;
  idle(4);
  g_npush = 0;
}

/* One CS_n-low frame: nbits bits of tx (all of it when nbits < 0), SCK low
 * and high two cycles each, CS setup 6 cycles, hold 2, CS high 6. The host
 * samples MISO in the cycle before each SCK rise. Returns the step of the
 * last SCK rise. */
static long frame(const uint8_t *tx, int nbytes, int nbits, uint8_t *rx) {
  int total = nbits < 0 ? nbytes * 8 : nbits;
  int b;
  long last = -1;
  if (rx) memset(rx, 0, (size_t)nbytes);
  g_cs = 0;
  g_cs_fall = g_cyc;
  idle(4);
  if (total > (int)(sizeof g_rise / sizeof g_rise[0])) {
    printf("FAIL: frame too long for the harness\n");
    exit(2);
  }
  for (b = 0; b < total; b++) {
    g_mosi = (tx[b / 8] >> (7 - b % 8)) & 1;
    g_sck = 0;
    idle(2);
    if (rx && pin(g_cyc - 1, ELVER_PIN_MISO)) rx[b / 8] |= (uint8_t)(0x80 >> (b % 8));
    g_sck = 1;
    g_rise[b] = last = g_cyc;
    idle(2);
  }
  g_sck = 0;
  idle(2);
  g_cs = 1;
  g_mosi = 0;
  g_cs_rise = g_cyc;
  idle(6);
  return last;
}

static long cmd1(uint8_t c) { return frame(&c, 1, -1, NULL); }

/* RUN, then let the program go on long enough for the checks that follow. */
static long run_and_idle(void) {
  long r = cmd1(0x30);
  idle(200);
  return r;
}

static void write_word(int addr, uint32_t w) {
  uint8_t tx[5];
  tx[0] = 0x10;
  tx[1] = (uint8_t)addr;
  tx[2] = (uint8_t)(w >> 16);
  tx[3] = (uint8_t)(w >> 8);
  tx[4] = (uint8_t)w;
  frame(tx, 5, -1, NULL);
}

static void load_prog(const uint32_t *w, int n) {
  int i;
  for (i = 0; i < n; i++) write_word(i, w[i]);
}

static uint32_t read_word(int addr) {
  uint8_t tx[6] = {0x11, 0, 0, 0, 0, 0}, rx[6];
  tx[1] = (uint8_t)addr;
  frame(tx, 6, -1, rx);
  check_eq(rx[2], 0, "READ_WORD byte 2 is 0");
  return ((uint32_t)rx[3] << 16) | ((uint32_t)rx[4] << 8) | rx[5];
}

/* READ_STATUS: st gets status bytes 0..9; returns the summary byte. */
static int read_status(uint8_t *st) {
  uint8_t tx[12] = {0x20}, rx[12];
  frame(tx, 12, -1, rx);
  memcpy(st, rx + 2, 10);
  check_eq(rx[0], rx[1], "summary in bytes 0 and 1");
  return rx[0];
}

/* Returns the step of the edge on which the load is applied. */
static long load_time(uint32_t coarse, uint32_t fine) {
  uint8_t tx[7];
  tx[0] = 0x40;
  tx[1] = (uint8_t)(coarse >> 24);
  tx[2] = (uint8_t)(coarse >> 16);
  tx[3] = (uint8_t)(coarse >> 8);
  tx[4] = (uint8_t)coarse;
  tx[5] = (uint8_t)(fine >> 8);
  tx[6] = (uint8_t)fine;
  /* last rise r: byte cycle r + 2, load on edge r + 3 */
  return frame(tx, 7, -1, NULL) + 3;
}

/* STREAM frame of nbytes bytes in total; rx gets every MISO byte. */
static void stream(uint8_t *rx, int nbytes) {
  static uint8_t tx[1024];
  memset(tx, 0, sizeof tx);
  tx[0] = 0x50;
  frame(tx, nbytes, -1, rx);
}

static long wait_stop(long max) {
  while (max-- > 0) {
    tick();
    if (!pin(g_cyc - 1, ELVER_PIN_RUNNING)) return g_cyc - 1;
  }
  return -1;
}

/* ------------------------------------------------------------ tests */

static void test_read_id_and_miso_oe(void) {
  uint8_t tx[6] = {0x01}, rx[6];
  reset();
  frame(tx, 6, -1, rx);
  check_eq(rx[0], 0x00, "READ_ID summary byte 0 after reset");
  check_eq(rx[1], 0x00, "READ_ID summary byte 1");
  check_eq(rx[2], 0x45, "READ_ID byte 2");
  check_eq(rx[3], 0x53, "READ_ID byte 3");
  check_eq(rx[4], 0x01, "READ_ID byte 4");
  check_eq(rx[5], 0x00, "READ_ID byte 5");
  /* CS fall sampled on edge s, synchronized on s+1, detected in cycle s+1:
   * MISO OE rises on edge s+2; the same two edges for the CS rise. */
  check_eq(pin(g_cs_fall + 1, ELVER_PIN_MISO_OE), 0, "MISO OE low one edge after CS fall");
  check_eq(pin(g_cs_fall + 2, ELVER_PIN_MISO_OE), 1, "MISO OE high two edges after CS fall");
  check_eq(pin(g_cs_rise + 1, ELVER_PIN_MISO_OE), 1, "MISO OE still high one edge after CS rise");
  check_eq(pin(g_cs_rise + 2, ELVER_PIN_MISO_OE), 0, "MISO OE low two edges after CS rise");
  check_eq(pin(g_cs_rise + 2, ELVER_PIN_MISO), 0, "MISO low outside a frame");
  /* first MISO bit changes on the edge after the detected rise: rise sampled
   * on r, detected in r+1, MISO takes bit 6 on r+2 (0x00 summary: all 0),
   * so look at READ_ID byte 2 (0x45): bit 6 of 0x45 is 1. */
  check_eq(pin(g_rise[16] + 1, ELVER_PIN_MISO), 0, "MISO holds bit 7 of 0x45 one edge after the rise");
  check_eq(pin(g_rise[16] + 2, ELVER_PIN_MISO), 1, "MISO takes bit 6 of 0x45 two edges after the rise");
}

static void test_run_latency(void) {
  static const uint32_t prog[] = {0x900003, 0x900000}; /* CAL on; HALT */
  uint8_t st[10];
  long r, e;
  reset();
  load_prog(prog, 2);
  r = run_and_idle();
  e = r + 3; /* 4th edge after the last SCK rise: r, r+1, r+2, r+3 */
  check_eq(pin(e - 1, ELVER_PIN_RUNNING), 0, "RUN: running low on the 3rd edge");
  check_eq(pin(e, ELVER_PIN_RUNNING), 1, "RUN: running high on the 4th edge");
  check_eq(pin(e - 1, ELVER_PIN_DAC_CAL_EN), 0, "RUN: CAL_EN low before issue");
  check_eq(pin(e, ELVER_PIN_DAC_CAL_EN), 1, "RUN: CAL on takes effect on its issue edge");
  check_eq(pin(e + 1, ELVER_PIN_RUNNING), 0, "HALT: running falls on its issue edge");
  check_eq(pin(e + 1, ELVER_PIN_DAC_CAL_EN), 0, "HALT: CAL_EN cleared by the safe state");
  check_eq(read_status(st) >> 5, 2, "HALT: summary state DONE");
  check_eq(st[0], 2, "HALT: status state DONE");
  check_eq(st[1], 0, "HALT: no error");
}

static void test_sel(void) {
  static const uint32_t prog1[] = {0x400003, 0x100005, 0x900000}; /* SEL CH3; WAIT 5; HALT */
  static const uint32_t prog2[] = {0x40000A, 0x400001, 0x100002, 0x900000};
  long r, e, k;
  int ok;
  reset();
  load_prog(prog1, 3);
  r = run_and_idle();
  e = r + 3;
  check_eq(oeb_ch(e), 0xFF, "SEL CH3: all OE high on the issue edge");
  ok = 1;
  for (k = e + 1; k <= e + 6; k++) ok &= oeb_ch(k) == 0xF7 && oeb_hk(k) == 1;
  check(ok, "SEL CH3: OE CH3 low from E+1 while WAIT 5 runs");
  check_eq(oeb_ch(e + 7), 0xFF, "SEL CH3: OE high again when HALT issues at E+7");
  check_eq(pin(e + 6, ELVER_PIN_RUNNING), 1, "WAIT 5 takes 6 cycles");
  check_eq(pin(e + 7, ELVER_PIN_RUNNING), 0, "HALT issues at E+7");

  /* SEL HK2; SEL CH1 back to back: HK enable never falls, CH1 at E+2 */
  load_prog(prog2, 4);
  r = run_and_idle();
  e = r + 3;
  check_eq(hk_sel(e - 1), 0, "HK_SEL 0 before SEL HK2");
  check_eq(hk_sel(e), 2, "SEL HK2: HK_SEL takes 2 on the issue edge");
  check(oeb_ch(e + 1) == 0xFF && oeb_hk(e + 1) == 1, "back-to-back SEL: pending HK enable overridden");
  ok = 1;
  for (k = e + 2; k <= e + 4; k++) ok &= oeb_ch(k) == 0xFD && oeb_hk(k) == 1;
  check(ok, "SEL CH1: OE CH1 low from its E+1");
  check(oeb_ch(e + 5) == 0xFF && oeb_hk(e + 5) == 1, "HALT: all OE high");
  check_eq(hk_sel(e + 5), 2, "HK_SEL kept by the safe state");
}

static void test_sample(void) {
  static const uint32_t prog[] = {0x400002, 0x500000, 0x900000}; /* SEL CH2; SAMPLE; HALT */
  uint8_t rx[12];
  long L, r, e, k;
  uint32_t fine_e;
  int ok, i;
  reset();
  load_prog(prog, 3);
  L = load_time(0x01020304, 0x0506);
  g_adc = 0x3FFF;
  r = cmd1(0x30);
  e = r + 4; /* SEL on r+3, SAMPLE on r+4 */
  while (g_cyc < e + 16) tick();
  g_adc = 0x1234; /* the value sampled on edge E+16 */
  tick();
  g_adc = 0x0AAA;
  idle(30);
  check_eq(pin(e - 1, ELVER_PIN_SMPCLK), 0, "SAMPLE: smpclk low before E");
  ok = 1;
  for (k = e; k < e + 8; k++) ok &= pin(k, ELVER_PIN_SMPCLK);
  check(ok, "SAMPLE: smpclk high E..E+7");
  ok = 1;
  for (k = e + 8; k <= e + 17; k++) ok &= !pin(k, ELVER_PIN_SMPCLK);
  check(ok, "SAMPLE: smpclk low from E+8");
  check_eq(oeb_ch(e), 0xFB, "SEL CH2 enable falls on the SAMPLE issue edge");
  check_eq(g_npush, 1, "SAMPLE: one push");
  fine_e = (uint32_t)(0x0506 + (e - L) / 750);
  if (g_npush >= 1) {
    check_eq(g_push[0].cyc, e + 16, "SAMPLE: push in cycle E+16");
    check_eq(g_push[0].tag, 2, "SAMPLE: tag CH2");
    check_eq((uint32_t)g_push[0].payload, (fine_e << 16) | 0x1234, "SAMPLE: payload fine(E) and bus of edge E+16");
    check_eq(g_push[0].pair, 0, "SAMPLE: single record");
  }
  check_eq(pin(e + 16, ELVER_PIN_RUNNING), 1, "SAMPLE lasts 17 cycles");
  check_eq(pin(e + 17, ELVER_PIN_RUNNING), 0, "HALT issues on E+17");
  check_eq(pin(e + 16, ELVER_PIN_CAP_AVAIL), 0, "cap_avail low in the push cycle");
  check_eq(pin(e + 17, ELVER_PIN_CAP_AVAIL), 1, "cap_avail follows the level on E+17");
  stream(rx, 12);
  check_eq(rx[2], 0x28, "stream: tag 2 with VALID");
  check_eq(rx[3], (fine_e >> 8) & 0xFF, "stream: fine high");
  check_eq(rx[4], fine_e & 0xFF, "stream: fine low");
  check_eq(rx[5], 0x12, "stream: sample high");
  check_eq(rx[6], 0x34, "stream: sample low");
  ok = 1;
  for (i = 7; i < 12; i++) ok &= rx[i] == 0;
  check(ok, "stream: empty FIFO gives an all-zero record");
  check_eq(elver_model_fifo_level(), 0, "stream: record committed");
  check_eq(pin(g_cyc - 1, ELVER_PIN_CAP_AVAIL), 0, "cap_avail low after the drain");
}

static void test_dacw(void) {
  static const uint32_t prog[] = {0x60A5C3, 0x900000}; /* DACW 0xA5C3; HALT */
  const int len = 16, half = 1;
  int sync[64], sck[64], sdo[64];
  int j, i, ok, bits = 0, nbits = 0;
  long r, e;
  reset();
  load_prog(prog, 2);
  r = cmd1(0x30);
  e = r + 3;
  idle(50);
  /* expected waveform from the event list of the specification */
  for (j = 0; j < 64; j++) {
    int s = j ? sync[j - 1] : 1, c = j ? sck[j - 1] : 0, d = j ? sdo[j - 1] : 0;
    if (j == 0) {
      s = 0;
      d = (0xA5C3 >> (len - 1)) & 1;
      c = 0;
    }
    for (i = 0; i < len; i++) {
      if (j == (2 * i + 1) * half) {
        c = 1;
        if (i >= 1) d = (0xA5C3 >> (len - 1 - i)) & 1;
      }
      if (j == (2 * i + 2) * half) c = 0;
    }
    if (j == (2 * len + 1) * half) {
      s = 1;
      d = 0;
    }
    sync[j] = s;
    sck[j] = c;
    sdo[j] = d;
  }
  check(pin(e - 1, ELVER_PIN_DAC_SYNC_N) && !pin(e - 1, ELVER_PIN_DAC_SCK), "DACW: idle before E");
  ok = 1;
  for (j = 0; j < 40; j++) {
    int good = pin(e + j, ELVER_PIN_DAC_SYNC_N) == sync[j] && pin(e + j, ELVER_PIN_DAC_SCK) == sck[j] &&
               pin(e + j, ELVER_PIN_DAC_SDO) == sdo[j];
    if (!good) printf("  DACW mismatch at E+%d\n", j);
    ok &= good;
  }
  check(ok, "DACW: SYNC, SCK and SDO edge for edge");
  check_eq(pin(e + 35, ELVER_PIN_RUNNING), 1, "DACW: 36 cycles");
  check_eq(pin(e + 36, ELVER_PIN_RUNNING), 0, "DACW: HALT on E+36");
  /* a mode-1 DAC samples SDO on SCK's falling edges */
  for (j = 1; j < 40; j++) {
    if (pin(e + j - 1, ELVER_PIN_DAC_SCK) && !pin(e + j, ELVER_PIN_DAC_SCK) &&
        !pin(e + j - 1, ELVER_PIN_DAC_SYNC_N)) {
      bits = (bits << 1) | pin(e + j - 1, ELVER_PIN_DAC_SDO);
      nbits++;
    }
  }
  check_eq(nbits, 16, "DACW: 16 falling edges in the frame");
  check_eq(bits, 0xA5C3, "DACW: deserialized word");
}

static void test_nested_loop(void) {
  /* CAL on; LOOP 2,4; LOOP 3,2; NOP; ENDLOOP; ENDLOOP; CAL off; HALT */
  static const uint32_t prog[] = {0x900003, 0xC40002, 0xC20003, 0x100000,
                                  0xA00000, 0xA00000, 0x900002, 0x900000};
  uint8_t st[10];
  long r, e, k;
  int ok = 1;
  reset();
  load_prog(prog, 8);
  r = run_and_idle();
  e = r + 3;
  for (k = e; k <= e + 9; k++) ok &= pin(k, ELVER_PIN_DAC_CAL_EN);
  check(ok, "2x3 loop: CAL_EN high E..E+9");
  check_eq(pin(e + 10, ELVER_PIN_DAC_CAL_EN), 0, "2x3 loop: 9 cycles, CAL off on E+10");
  check_eq(pin(e + 10, ELVER_PIN_RUNNING), 1, "2x3 loop: still running at CAL off");
  check_eq(pin(e + 11, ELVER_PIN_RUNNING), 0, "2x3 loop: HALT on E+11");
  read_status(st);
  check(st[0] == 2 && st[1] == 0, "2x3 loop: DONE without error");
}

static void test_loop_zero(void) {
  /* CAL on; LOOP 0,3; SEL CH1; WAIT 50; ENDLOOP; LOOP 5,1; ENDLOOP; CAL off; HALT */
  static const uint32_t prog[] = {0x900003, 0xC30000, 0x400001, 0x100032, 0xA00000,
                                  0xC10005, 0xA00000, 0x900002, 0x900000};
  uint8_t st[10];
  long r, e, k;
  int ok = 1;
  reset();
  load_prog(prog, 9);
  r = run_and_idle();
  e = r + 3;
  check(pin(e + 1, ELVER_PIN_DAC_CAL_EN) && pin(e + 2, ELVER_PIN_DAC_CAL_EN), "LOOP 0 and empty loop: one cycle each");
  check_eq(pin(e + 3, ELVER_PIN_DAC_CAL_EN), 0, "LOOP 0: body skipped, CAL off on E+3");
  check_eq(pin(e + 4, ELVER_PIN_RUNNING), 0, "LOOP 0: HALT on E+4");
  for (k = e - 1; k <= e + 10; k++) ok &= oeb_ch(k) == 0xFF;
  check(ok, "LOOP 0: skipped SEL never enables");
  read_status(st);
  check(st[0] == 2 && st[1] == 0, "LOOP 0: DONE without error");
}

static void test_wait_time(void) {
  static const uint32_t prog1[] = {0x300FFF, 0x900003, 0x900000}; /* WAIT_TIME 0x0FFF; CAL on; HALT */
  static const uint32_t prog2[] = {0x300001, 0x900003, 0x900001, 0x900000}; /* ..0x0001; CAL on; TSTAMP; HALT */
  uint8_t st[10];
  long L, r, e, k;
  int sum;
  reset();
  load_prog(prog1, 3);
  L = load_time(0, 0x1000);
  r = cmd1(0x30);
  e = r + 3;
  check(e - L < 750, "WAIT_TIME LATE: fine still 0x1000 at issue");
  check_eq(pin(e, ELVER_PIN_DAC_CAL_EN), 0, "WAIT_TIME past: CAL still off on E");
  check_eq(pin(e + 1, ELVER_PIN_DAC_CAL_EN), 1, "WAIT_TIME past: one cycle, CAL on on E+1");
  sum = read_status(st);
  check_eq(st[3], 0x02, "WAIT_TIME past: LATE set");
  check_eq(sum, 0x42, "WAIT_TIME past: summary DONE and timing bit");

  /* across the wrap: fine 0xFFFE -> 0x0001 three ticks later, coarse 7 -> 8 */
  load_prog(prog2, 4);
  L = load_time(7, 0xFFFE);
  g_npush = 0;
  r = cmd1(0x30);
  e = r + 3;
  for (k = 0; g_cyc < L + 2300; k++) tick();
  check_eq(pin(L + 2250, ELVER_PIN_DAC_CAL_EN), 0, "WAIT_TIME wrap: fine takes 1 on L+2250");
  check_eq(pin(L + 2251, ELVER_PIN_DAC_CAL_EN), 1, "WAIT_TIME wrap: next issue one edge later");
  check_eq(g_npush, 2, "TSTAMP: two pushes");
  if (g_npush == 2) {
    check(g_push[0].cyc == L + 2252 && g_push[0].tag == 12 && g_push[0].payload == 8 && g_push[0].pair == 1,
          "TSTAMP: coarse record 8 on its issue cycle");
    check(g_push[1].cyc == L + 2253 && g_push[1].tag == 13 && g_push[1].payload == 0x00010002 &&
              g_push[1].pair == 2,
          "TSTAMP: fine record 0x0001, prescaler 2, next cycle");
  }
  check_eq(pin(L + 2254, ELVER_PIN_RUNNING), 0, "TSTAMP: 2 cycles, HALT on L+2254");
  read_status(st);
  check_eq(st[3] & 0x02, 0, "WAIT_TIME wrap: not LATE");
  check_eq(st[4], 2, "TSTAMP: level 2");
}

static void test_errors(void) {
  static const uint32_t prog[] = {0x400001, 0xB00000}; /* SEL CH1; illegal */
  uint8_t st[10];
  long r, e;
  int sum, i, ok;
  reset();
  load_prog(prog, 2);
  r = run_and_idle();
  e = r + 3;
  check_eq(pin(e, ELVER_PIN_RUNNING), 1, "illegal: SEL issues");
  check_eq(pin(e + 1, ELVER_PIN_RUNNING), 0, "illegal: running falls where the word would issue");
  check_eq(pin(e + 1, ELVER_PIN_ERROR), 1, "illegal: error_o rises");
  check(oeb_ch(e + 1) == 0xFF && oeb_ch(e + 2) == 0xFF, "illegal: pending enable cancelled");
  sum = read_status(st);
  check_eq(sum, 0x60, "illegal: summary ERROR");
  {
    static const uint8_t exp[10] = {3, 1, 1, 0, 0, 0, 0, 0, 0, 0};
    ok = 1;
    for (i = 0; i < 10; i++) ok &= st[i] == exp[i];
    check(ok, "illegal: status bytes 3,1,1,0...");
  }

  /* never-written word 0 after reset */
  reset();
  cmd1(0x30);
  idle(4);
  read_status(st);
  check(st[0] == 3 && st[1] == 4 && st[2] == 0, "unwritten word 0: ERROR UNWRITTEN at 0");

  /* SAMPLE with no source; CMPW_HI alone; running past the last word */
  reset();
  write_word(0, 0x500000);
  cmd1(0x30);
  read_status(st);
  check(st[0] == 3 && st[1] == 6 && st[2] == 0, "SAMPLE without SEL: NO_SOURCE at 0");
  write_word(0, 0x800010);
  cmd1(0x30);
  read_status(st);
  check(st[0] == 3 && st[1] == 3 && st[2] == 0, "lone CMPW_HI: STRUCT at 0");
  for (i = 0; i < 64; i++) write_word(i, 0x100000);
  cmd1(0x30);
  idle(80);
  read_status(st);
  check(st[0] == 3 && st[1] == 5 && st[2] == 64, "64 NOPs: PC_OVERFLOW at 64");
  /* third loop level */
  write_word(0, 0xC60002);
  write_word(1, 0xC40002);
  write_word(2, 0xC20002);
  write_word(6, 0xA00000);
  write_word(5, 0xA00000);
  write_word(4, 0xA00000);
  cmd1(0x30);
  read_status(st);
  check(st[0] == 3 && st[1] == 2 && st[2] == 2, "third LOOP level: LOOP_DEPTH at 2");
  /* RUN from ERROR clears the error; error_o falls on the issue edge */
  write_word(2, 0x900000);
  r = run_and_idle();
  check(pin(r + 2, ELVER_PIN_ERROR) == 1 && pin(r + 3, ELVER_PIN_ERROR) == 0, "RUN clears error_o on issue");
  read_status(st);
  check(st[0] == 2 && st[1] == 0 && st[2] == 0, "RUN from ERROR: DONE, error cleared");
}

static void test_fifo_overflow(void) {
  /* SEL CH0; LOOP 66,2; SAMPLE; ENDLOOP; HALT */
  static const uint32_t prog_a[] = {0x400000, 0xC20042, 0x500000, 0xA00000, 0x900000};
  static const uint32_t prog_b[] = {0x900001, 0x900000};           /* TSTAMP; HALT */
  static const uint32_t prog_c[] = {0x400005, 0x500000, 0x900000}; /* SEL CH5; SAMPLE; HALT */
  static uint8_t rx[2 + 5 * 62];
  uint8_t st[10], first[4];
  int sum, i, ok;
  reset();
  g_adc = 0x0123;
  load_prog(prog_a, 5);
  g_npush = 0;
  cmd1(0x30);
  check(wait_stop(2000) > 0, "overflow: program ends");
  check_eq(g_npush, 66, "overflow: 66 pushes requested");
  sum = read_status(st);
  check_eq(st[4], 64, "overflow: level 64");
  check_eq((st[5] << 8) | st[6], 2, "overflow: 2 dropped");
  check_eq(st[3], 0x08, "overflow: OVERFLOW flag");
  check_eq(sum, 0x54, "overflow: summary DONE, CAP_AVAIL, OVERFLOW");

  stream(rx, 7); /* one record: committed at the load of the next first byte */
  check_eq(rx[2], 0x08, "overflow: first record CH0, VALID, no DROPPED");
  read_status(st);
  check_eq(st[4], 63, "overflow: level 63 after one record");

  load_prog(prog_b, 2);
  cmd1(0x30);
  idle(5);
  read_status(st);
  check_eq(st[4], 63, "TSTAMP pair with one free slot: both dropped");
  check_eq((st[5] << 8) | st[6], 4, "TSTAMP pair: dropped count + 2");

  stream(rx, 7);
  load_prog(prog_c, 3);
  cmd1(0x30);
  idle(30);
  read_status(st);
  check_eq(st[4], 63, "after drain: the new sample is accepted");

  /* a frame that ends inside a record rewinds it */
  stream(rx, 4);
  first[0] = rx[2];
  first[1] = rx[3];
  read_status(st);
  check_eq(st[4], 63, "rewind: level unchanged");
  check_eq(st[3] & 0x10, 0, "rewind: byte-boundary end after STREAM acted is no framing error");
  stream(rx, 7);
  check(rx[2] == first[0] && rx[3] == first[1], "rewind: the same record is sent again");
  read_status(st);
  check_eq(st[4], 62, "rewind: committed the second time");

  stream(rx, 2 + 5 * 62);
  ok = 1;
  for (i = 0; i < 61; i++) ok &= rx[2 + 5 * i] == 0x08 && rx[7 + 5 * i - 1] == 0x23;
  check(ok, "drain: 61 CH0 records with sample 0x123");
  check_eq(rx[2 + 5 * 61], 0x5C, "drain: last record CH5 with VALID and DROPPED");
  read_status(st);
  check_eq(st[4], 0, "drain: FIFO empty");
}

static void test_host_errors(void) {
  static const uint32_t prog[] = {0x1007D0, 0x900000}; /* WAIT 2000; HALT */
  uint8_t tx[5] = {0x10, 0x01, 0x90, 0x00, 0x03};
  uint8_t st[10], bad = 0x77;
  int sum;
  reset();
  check_eq(read_word(5), 0, "READ_WORD of an unwritten word reads 0");
  cmd1(0x00);
  read_status(st);
  check_eq(st[3], 0, "clean flags after reset");
  frame(tx, 1, 3, NULL);
  sum = read_status(st);
  check_eq(st[3], 0x10, "CS release mid-byte: FRAMING");
  check_eq(sum & 1, 1, "FRAMING in the summary");
  cmd1(0x60);
  read_status(st);
  check_eq(st[3], 0, "CLEAR_FLAGS");
  frame(tx, 3, -1, NULL);
  read_status(st);
  check_eq(st[3], 0x10, "WRITE_WORD ended after 3 bytes: FRAMING");
  cmd1(0x60);
  frame(&bad, 1, -1, NULL);
  read_status(st);
  check_eq(st[3], 0x40, "unknown command: BAD_CMD");
  cmd1(0x60);
  tx[1] = 64;
  frame(tx, 5, -1, NULL);
  read_status(st);
  check_eq(st[3], 0x40, "WRITE_WORD to 64: BAD_CMD");
  cmd1(0x60);

  load_prog(prog, 2);
  cmd1(0x30);
  tx[1] = 1;
  frame(tx, 5, -1, NULL); /* refused: HALT stays */
  cmd1(0x30);
  sum = read_status(st);
  check_eq(sum, 0x21, "while running: summary RUNNING with BUSY");
  check_eq(st[3], 0x20, "while running: BUSY");
  check(wait_stop(3000) > 0, "WAIT 2000 ends");
  check_eq(read_word(1), 0x900000, "refused write left the word unchanged");
  check_eq(read_word(0), 0x1007D0, "READ_WORD word 0");
}

static void test_abort_dac(void) {
  static const uint32_t prog[] = {0xC20014, 0x60FFFF, 0xA00000, 0x900000}; /* LOOP 20: DACW */
  uint8_t st[10];
  long r, e, ra, k, phase;
  int ok = 1;
  reset();
  load_prog(prog, 4);
  r = cmd1(0x30);
  e = r + 4; /* first DACW */
  idle(7);
  ra = cmd1(0x31);
  idle(200);
  phase = (ra + 2 - e) % 36;
  check_eq(pin(ra + 2, ELVER_PIN_RUNNING), 1, "ABORT: running until the edge after the byte cycle");
  check_eq(pin(ra + 2, ELVER_PIN_DAC_SYNC_N), phase < 33 ? 0 : 1, "ABORT: DAC frame state before the abort edge");
  check_eq(pin(ra + 2, ELVER_PIN_DAC_SCK), (phase < 33 && (phase & 1)) ? 1 : 0, "ABORT: DAC SCK before the abort edge");
  check_eq(pin(ra + 3, ELVER_PIN_RUNNING), 0, "ABORT: stopped on the 4th edge after the last SCK rise");
  for (k = ra + 3; k < ra + 200; k++)
    ok &= pin(k, ELVER_PIN_DAC_SYNC_N) && !pin(k, ELVER_PIN_DAC_SCK) && !pin(k, ELVER_PIN_DAC_SDO);
  check(ok, "ABORT: SYNC high, SCK and SDO low from the abort edge on");
  read_status(st);
  check_eq(st[0], 4, "ABORT: state ABORTED");
}

static void test_wait_trig(void) {
  /* WAIT_TRIG 0; CAL on; WAIT_TRIG 100; CAL off; HALT */
  static const uint32_t prog[] = {0x200000, 0x900003, 0x200064, 0x900002, 0x900000};
  uint8_t st[10];
  long t0, e2;
  int sum;
  reset();
  load_prog(prog, 5);
  cmd1(0x30);
  idle(20);
  check_eq(pin(g_cyc - 1, ELVER_PIN_RUNNING), 1, "WAIT_TRIG 0 waits");
  g_trig = 1;
  t0 = g_cyc;
  idle(300);
  check_eq(pin(t0 + 1, ELVER_PIN_DAC_CAL_EN), 0, "WAIT_TRIG: not yet on the 2nd edge");
  check_eq(pin(t0 + 2, ELVER_PIN_DAC_CAL_EN), 1, "WAIT_TRIG: next issue on the 3rd edge");
  e2 = t0 + 3;
  check_eq(pin(e2 + 99, ELVER_PIN_DAC_CAL_EN), 1, "WAIT_TRIG 100: waits 100 cycles");
  check_eq(pin(e2 + 100, ELVER_PIN_DAC_CAL_EN), 0, "WAIT_TRIG 100: timeout, CAL off on E+100");
  check_eq(pin(e2 + 101, ELVER_PIN_RUNNING), 0, "WAIT_TRIG 100: HALT on E+101");
  sum = read_status(st);
  check_eq(st[3], 0x04, "WAIT_TRIG 100: TRIG_TIMEOUT");
  check_eq(sum, 0x42, "WAIT_TRIG 100: summary timing bit");
  g_trig = 0;
}

static void test_cmpw(void) {
  /* SEL CH0; SAMPLE; CMPW 200..300; CMPW 50..150; HALT */
  static const uint32_t prog[] = {0x400000, 0x500000, 0x7000C8, 0x80012C, 0x700032, 0x800096, 0x900000};
  static const uint32_t halt[] = {0x900000};
  uint8_t st[10];
  long r, e;
  int sum;
  reset();
  g_adc = 100;
  load_prog(prog, 7);
  r = run_and_idle();
  e = r + 3 + 1 + 17; /* first CMPW word */
  check_eq(pin(e + 1, ELVER_PIN_FAIL), 0, "CMPW: fail_o low in the compare cycle");
  check_eq(pin(e + 2, ELVER_PIN_FAIL), 1, "CMPW: fail_o on E+2");
  check_eq(pin(e + 3, ELVER_PIN_RUNNING), 1, "CMPW: second pair running");
  check_eq(pin(e + 4, ELVER_PIN_RUNNING), 0, "CMPW: two cycles per pair, HALT on E+4");
  sum = read_status(st);
  check_eq(st[3], 0x01, "CMPW: FAIL flag");
  check_eq((st[7] << 8) | st[8], 1, "CMPW: one fail counted");
  check_eq(st[9], 0x82, "CMPW: first fail at word 2");
  check_eq(sum, 0x58, "CMPW: summary DONE, CAP_AVAIL, FAIL");
  load_prog(halt, 1);
  r = run_and_idle();
  check(pin(r + 2, ELVER_PIN_FAIL) == 1 && pin(r + 3, ELVER_PIN_FAIL) == 0, "RUN clears FAIL");
  read_status(st);
  check(st[3] == 0 && st[7] == 0 && st[8] == 0 && st[9] == 0, "RUN clears fail count and first fail");
  check_eq(st[4], 1, "RUN keeps the FIFO");
}

static void test_read_time(void) {
  uint8_t tx[8] = {0x21}, rx[8];
  long L, b;
  uint32_t fine;
  reset();
  L = load_time(0xDEADBEEF, 0x1234);
  idle(1000);
  frame(tx, 8, -1, rx);
  b = g_rise[7] + 2; /* byte cycle of the command byte */
  fine = (uint32_t)(0x1234 + (b - L) / 750);
  check(rx[2] == 0xDE && rx[3] == 0xAD && rx[4] == 0xBE && rx[5] == 0xEF, "READ_TIME: coarse");
  check_eq((rx[6] << 8) | rx[7], fine, "READ_TIME: fine of the byte cycle");
}

int main(void) {
  elver_model_init();
  test_read_id_and_miso_oe();
  test_run_latency();
  test_sel();
  test_sample();
  test_dacw();
  test_nested_loop();
  test_loop_zero();
  test_wait_time();
  test_errors();
  test_fifo_overflow();
  test_host_errors();
  test_abort_dac();
  test_wait_trig();
  test_cmpw();
  test_read_time();
  printf("%d passed, %d failed\n", g_pass, g_fail);
  return g_fail ? 1 : 0;
}
