/* Stand-alone check of the reference model: bit-banged SPI frames at
 * SCK = clk/4 and cycle-exact expectations worked out by hand from the
 * specification, at the default and two other parameter sets; the same
 * stimulus replayed through the command-port entry; command-port cases.
 * Exits non-zero on any failure. */
#define _POSIX_C_SOURCE 200809L
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <signal.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>

#include "elver_model.h"

#define TRACE_MAX (1L << 20)
#define PUSH_MAX 4096

/* pins during cycle k (after edge k) */
static int g_trace[TRACE_MAX];
static long g_cyc;
static int g_rst = 1, g_sck, g_cs = 1, g_mosi, g_trig, g_adc;

/* Pin stimulus of every step, kept for the replay through the command-port
 * entry: [rst, sck, cs, mosi, trig, adc]. */
static int g_stim[TRACE_MAX][6];
/* push of every step: [valid, tag, payload, pair] */
static int g_ptrace[TRACE_MAX][4];
static long g_phase_start;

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
  g_stim[g_cyc][0] = g_rst;
  g_stim[g_cyc][1] = g_sck;
  g_stim[g_cyc][2] = g_cs;
  g_stim[g_cyc][3] = g_mosi;
  g_stim[g_cyc][4] = g_trig;
  g_stim[g_cyc][5] = g_adc;
  g_trace[g_cyc] = elver_model_step(g_rst, g_sck, g_cs, g_mosi, g_trig, g_adc);
  g_ptrace[g_cyc][0] = elver_model_push(&tag, &payload, &pair);
  g_ptrace[g_cyc][1] = g_ptrace[g_cyc][0] ? tag : 0;
  g_ptrace[g_cyc][2] = g_ptrace[g_cyc][0] ? payload : 0;
  g_ptrace[g_cyc][3] = g_ptrace[g_cyc][0] ? pair : 0;
  if (g_ptrace[g_cyc][0] && g_npush < PUSH_MAX) {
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

/* ------------------------------------------- other parameter sets */

/* DACW d with frame length len and DAC_DIV = 2 * half, issued on edge e:
 * SYNC, SCK and SDO edge for edge from the event list of section 5, the
 * instruction length, and the word a mode-1 DAC deserializes. */
static void check_dacw(long e, uint32_t d, int len, int half, const char *tag) {
  char what[128];
  int j, i, ok = 1, bits = 0, nbits = 0;
  int s = 1, c = 0, q = 0;
  int frame = (2 * len + 4) * half;
  for (j = 0; j < frame + 4; j++) {
    if (j == 0) {
      s = 0;
      q = (int)((d >> (len - 1)) & 1u);
      c = 0;
    }
    for (i = 0; i < len; i++) {
      if (j == (2 * i + 1) * half) {
        c = 1;
        if (i >= 1) q = (int)((d >> (len - 1 - i)) & 1u);
      }
      if (j == (2 * i + 2) * half) c = 0;
    }
    if (j == (2 * len + 1) * half) {
      s = 1;
      q = 0;
    }
    if (j >= frame) s = 1;
    if (pin(e + j, ELVER_PIN_DAC_SYNC_N) != s || pin(e + j, ELVER_PIN_DAC_SCK) != c ||
        pin(e + j, ELVER_PIN_DAC_SDO) != q) {
      if (ok) printf("  %s: DACW mismatch at E+%d\n", tag, j);
      ok = 0;
    }
    if (j >= 1 && pin(e + j - 1, ELVER_PIN_DAC_SCK) && !pin(e + j, ELVER_PIN_DAC_SCK) &&
        !pin(e + j - 1, ELVER_PIN_DAC_SYNC_N)) {
      bits = (bits << 1) | pin(e + j - 1, ELVER_PIN_DAC_SDO);
      nbits++;
    }
  }
  snprintf(what, sizeof what, "%s: DACW SYNC, SCK and SDO edge for edge", tag);
  check(ok, what);
  snprintf(what, sizeof what, "%s: DACW lasts (LEN+2)*DIV = %d cycles", tag, frame);
  check(pin(e + frame - 1, ELVER_PIN_RUNNING) == 1 && pin(e + frame, ELVER_PIN_RUNNING) == 0, what);
  snprintf(what, sizeof what, "%s: DACW falling edges in the frame", tag);
  check_eq(nbits, len, what);
  snprintf(what, sizeof what, "%s: DACW deserialized word", tag);
  check_eq(bits, (long)d, what);
}

/* CONV_CYCLES 8, DAC_FRAME_LEN 20, DAC_DIV 4, FINE_DIV 750. */
static void test_params_a(void) {
  static const uint32_t prog_s[] = {0x400002, 0x500000, 0x900000}; /* SEL CH2; SAMPLE; HALT */
  static const uint32_t prog_d[] = {0x6A5C3F, 0x900000};           /* DACW 0xA5C3F; HALT */
  static const uint32_t prog_f[] = {0x6FFFFF, 0x900000};           /* DACW all ones, no rsv bits */
  uint8_t st[10];
  long L, r, e, k;
  uint32_t fine_e;
  int ok;
  reset();
  load_prog(prog_s, 3);
  L = load_time(0, 0x0506);
  g_adc = 0x3FFF;
  r = cmd1(0x30);
  e = r + 4;
  while (g_cyc < e + 8) tick();
  g_adc = 0x2345; /* sampled on edge E+8 */
  tick();
  g_adc = 0x0AAA;
  idle(30);
  ok = pin(e - 1, ELVER_PIN_SMPCLK) == 0;
  for (k = e; k < e + 4; k++) ok &= pin(k, ELVER_PIN_SMPCLK);
  for (k = e + 4; k <= e + 10; k++) ok &= !pin(k, ELVER_PIN_SMPCLK);
  check(ok, "set A: SAMPLE smpclk high E..E+3 (CONV_CYCLES/2)");
  check(pin(e + 8, ELVER_PIN_RUNNING) == 1 && pin(e + 9, ELVER_PIN_RUNNING) == 0,
        "set A: SAMPLE lasts CONV_CYCLES+1 = 9 cycles");
  fine_e = (uint32_t)(0x0506 + (e - L) / 750);
  check_eq(g_npush, 1, "set A: SAMPLE one push");
  if (g_npush >= 1) {
    check_eq(g_push[0].cyc, e + 8, "set A: SAMPLE push in cycle E+8");
    check_eq((uint32_t)g_push[0].payload, (fine_e << 16) | 0x2345, "set A: SAMPLE payload, bus of edge E+8");
  }
  load_prog(prog_d, 2);
  r = cmd1(0x30);
  idle(120);
  check_dacw(r + 3, 0xA5C3F, 20, 2, "set A");
  load_prog(prog_f, 2);
  r = cmd1(0x30);
  idle(120);
  check_dacw(r + 3, 0xFFFFF, 20, 2, "set A, 20 ones");
  read_status(st);
  check(st[0] == 2 && st[1] == 0, "set A: a 20-bit DACW word is legal");
}

/* CONV_CYCLES 16, DAC_FRAME_LEN 12, DAC_DIV 2, FINE_DIV 5. */
static void test_params_b(void) {
  static const uint32_t prog_d[] = {0x600ABC, 0x900000};           /* DACW 0xABC; HALT */
  static const uint32_t prog_x[] = {0x601ABC, 0x900000};           /* bit 12 is reserved */
  static const uint32_t prog_s[] = {0x400009, 0x500000, 0x900000}; /* SEL HK1; SAMPLE; HALT */
  static const uint32_t prog_t[] = {0x300002, 0x900003, 0x900001, 0x900000};
  uint8_t st[10], tx[8] = {0x21}, rx[8];
  long L, r, e, b;
  uint32_t fine_e;
  reset();
  load_prog(prog_d, 2);
  r = cmd1(0x30);
  idle(60);
  check_dacw(r + 3, 0xABC, 12, 1, "set B");
  load_prog(prog_x, 2);
  cmd1(0x30);
  read_status(st);
  check(st[0] == 3 && st[1] == 1 && st[2] == 0, "set B: DACW with bit 12 set is ILLEGAL");

  /* fine time of a sample record at 5 cycles a tick */
  load_prog(prog_s, 3);
  L = load_time(0, 0x0100);
  r = cmd1(0x30);
  e = r + 4;
  idle(40);
  fine_e = (uint32_t)(0x0100 + (e - L) / 5);
  check_eq(g_npush, 1, "set B: SAMPLE one push");
  if (g_npush >= 1) {
    check_eq(g_push[0].tag, 9, "set B: SAMPLE tag HK1");
    check_eq((uint32_t)g_push[0].payload >> 16, fine_e, "set B: SAMPLE fine time (E-L)/5 ticks on");
  }

  /* WAIT_TIME across the wrap: fine 0xFFF0 loaded on edge L, 18 ticks to
   * 0x0002 on edge L+90 (coarse 7 -> 8 on the tick to 0x0000). */
  load_prog(prog_t, 4);
  L = load_time(7, 0xFFF0);
  g_npush = 0;
  r = cmd1(0x30);
  e = r + 3;
  check(e < L + 90 && (e - L) / 5 < 16, "set B: WAIT_TIME issues before the wrap");
  while (g_cyc < L + 120) tick();
  check(pin(L + 90, ELVER_PIN_DAC_CAL_EN) == 0 && pin(L + 91, ELVER_PIN_DAC_CAL_EN) == 1,
        "set B: WAIT_TIME 0x0002 ends on the tick after the wrap, next issue one edge later");
  check_eq(g_npush, 2, "set B: TSTAMP two pushes");
  if (g_npush == 2) {
    check(g_push[0].cyc == L + 92 && g_push[0].payload == 8, "set B: TSTAMP coarse 8 after the wrap");
    check_eq((uint32_t)g_push[1].payload, 0x00020002, "set B: TSTAMP fine 0x0002, prescaler 2");
  }
  read_status(st);
  check_eq(st[3] & 0x02, 0, "set B: WAIT_TIME across the wrap is not LATE");

  /* READ_TIME: fine of the byte cycle, 5 cycles a tick */
  L = load_time(0xDEADBEEF, 0x1234);
  idle(1000);
  frame(tx, 8, -1, rx);
  b = g_rise[7] + 2;
  check_eq((rx[6] << 8) | rx[7], (uint32_t)(0x1234 + (b - L) / 5), "set B: READ_TIME fine");
}

/* ------------------------------- replay through the command-port entry */

/* The same pin stimulus as from `from` to `to`, turned into command-port
 * events by the specification's SPI rules (section 12, "SPI"), written here
 * again: two-flop synchronizers, detected edges, bit count, byte cycle one
 * cycle after the eighth rise. The sequencer pins and pushes must equal those
 * of the SPI entry on every step, and every MISO bit of the SPI entry must be
 * the bit of the byte elver_model_tx_byte() offered at its tx_load. */
static void replay_cmd(long from, long to, int conv, int len, int div, int fine_div, const char *tag) {
  const int spi_pins = (1 << ELVER_PIN_MISO) | (1 << ELVER_PIN_MISO_OE);
  int meta[3], sync[3], prev[3]; /* sck, cs, mosi */
  int bits = 0, shift = 0, rx_pend = 0, rx_byte = 0, tx_cur = 0, tx_bit = 0, in_frame = 0;
  long k, bad_pins = -1, bad_push = -1, bad_miso = -1, loads = 0;
  char what[160];
  int i;
  elver_model_init(conv, len, div, fine_div);
  for (k = from; k < to; k++) {
    const int *in = g_stim[k];
    int pins, tag = 0, payload = 0, pair = 0, pushed;
    if (!in[0]) {
      meta[0] = sync[0] = prev[0] = 0;
      meta[1] = sync[1] = prev[1] = 1;
      meta[2] = sync[2] = prev[2] = 0;
      bits = shift = rx_pend = rx_byte = tx_cur = tx_bit = in_frame = 0;
      pins = elver_model_step_cmd(0, 0, 0, 0, 0, 0, 0, 0, in[4], in[5]);
    } else {
      int sck_rise = sync[0] && !prev[0];
      int cs_fall = !sync[1] && prev[1];
      int cs_rise = sync[1] && !prev[1];
      int counted = sck_rise && !sync[1] && !cs_fall;
      int eighth = counted && bits == 7;
      int tx_load = cs_fall || eighth;
      int offered = elver_model_tx_byte();
      pins = elver_model_step_cmd(1, cs_fall, tx_load, rx_pend, rx_byte, cs_rise && bits == 0,
                                  cs_rise && bits != 0, 0, in[4], in[5]);
      rx_pend = eighth;
      if (cs_rise) {
        bits = 0;
        in_frame = 0;
      } else if (cs_fall) {
        bits = 0;
        in_frame = 1;
      } else if (counted) {
        shift = ((shift << 1) | sync[2]) & 0xFF;
        if (eighth) rx_byte = shift;
        bits = (bits + 1) & 7;
      }
      /* MISO of the SPI entry on this edge */
      if (tx_load) {
        tx_cur = offered;
        tx_bit = 7;
        loads++;
      } else if (counted && in_frame) {
        tx_bit--;
      }
      if (in_frame && tx_bit >= 0 && bad_miso < 0 &&
          ((g_trace[k] >> ELVER_PIN_MISO) & 1) != ((tx_cur >> tx_bit) & 1))
        bad_miso = k;
    }
    for (i = 0; i < 3; i++) {
      prev[i] = sync[i];
      sync[i] = meta[i];
    }
    meta[0] = in[1];
    meta[1] = in[2];
    meta[2] = in[3];
    pushed = elver_model_push(&tag, &payload, &pair);
    if (bad_pins < 0 && (pins != (g_trace[k] & ~spi_pins) || (pins & spi_pins))) bad_pins = k;
    if (bad_push < 0 && (pushed != g_ptrace[k][0] || tag != g_ptrace[k][1] ||
                         payload != g_ptrace[k][2] || pair != g_ptrace[k][3]))
      bad_push = k;
  }
  snprintf(what, sizeof what, "%s: command-port entry gives the SPI entry's pins on all %ld steps (first miss %ld)",
           tag, to - from, bad_pins);
  check(bad_pins < 0, what);
  snprintf(what, sizeof what, "%s: command-port entry gives the same pushes (first miss %ld)", tag, bad_push);
  check(bad_push < 0, what);
  snprintf(what, sizeof what, "%s: every MISO bit from the offered tx_byte, %ld loads (first miss %ld)", tag,
           loads, bad_miso);
  check(bad_miso < 0 && loads > 20, what);
}

/* ------------------------------------------- command-port entry cases */

static int g_c_frame_start, g_c_tx_load, g_c_rx_valid, g_c_rx_byte, g_c_frame_end, g_c_frame_error,
    g_c_refused;
static int g_spi_pins_seen;

/* Companion hooks scheduled by step: the step of edge s takes the values of
 * cycle s - 1. ext_stop and mem_test are high for the steps [from, to); the
 * time-load port loads at one step. */
static long g_h_stop_from = -1, g_h_stop_to = -1, g_h_mtest_from = -1, g_h_mtest_to = -1;
static long g_h_tload_at = -1;
static uint32_t g_h_tload_coarse, g_h_tload_fine;
/* after every command-port step: [coarse, fine, presc, host_load, state, flags] */
static long g_cinfo[TRACE_MAX][6];

static void hooks_clear(void) {
  g_h_stop_from = g_h_stop_to = g_h_mtest_from = g_h_mtest_to = g_h_tload_at = -1;
}

/* One edge at the command port with the signals of the cycle before it;
 * returns the byte taken when tx_load is set. */
static int cstep(void) {
  int taken = elver_model_tx_byte();
  int tag, payload, pair;
  long k = g_cyc;
  if (g_cyc >= TRACE_MAX) {
    printf("FAIL: trace buffer full\n");
    exit(2);
  }
  elver_model_set_hooks(k >= g_h_stop_from && k < g_h_stop_to, k == g_h_tload_at,
                        (int)g_h_tload_coarse, (int)g_h_tload_fine,
                        k >= g_h_mtest_from && k < g_h_mtest_to);
  g_trace[g_cyc] = elver_model_step_cmd(g_rst, g_c_frame_start, g_c_tx_load, g_c_rx_valid, g_c_rx_byte,
                                        g_c_frame_end, g_c_frame_error, g_c_refused, g_trig, g_adc);
  g_spi_pins_seen |= g_trace[g_cyc] & ((1 << ELVER_PIN_MISO) | (1 << ELVER_PIN_MISO_OE));
  g_cinfo[k][0] = (long)(uint32_t)elver_model_coarse();
  g_cinfo[k][1] = elver_model_fine();
  g_cinfo[k][2] = elver_model_presc();
  g_cinfo[k][3] = elver_model_host_load();
  g_cinfo[k][4] = elver_model_state();
  g_cinfo[k][5] = elver_model_flags();
  if (elver_model_push(&tag, &payload, &pair) && g_npush < PUSH_MAX) {
    g_push[g_npush].cyc = k;
    g_push[g_npush].tag = tag;
    g_push[g_npush].payload = payload;
    g_push[g_npush].pair = pair;
    g_npush++;
  }
  g_cyc++;
  g_c_frame_start = g_c_tx_load = g_c_rx_valid = g_c_rx_byte = 0;
  g_c_frame_end = g_c_frame_error = g_c_refused = 0;
  return taken;
}

static void cidle(int n) {
  while (n-- > 0) cstep();
}

static void creset(void) {
  g_rst = 0;
  cidle(4);
  g_rst = 1;
  cidle(4);
}

/* A frame at the pace of a slow front end: frame start with the first load,
 * then per byte 12 quiet cycles, its last-bit cycle with the next load and
 * the byte cycle after it. end: 0 frame end after the last byte cycle, 1 frame
 * end in the cycle of the last byte cycle, 2 framing error (mid-byte). rx gets
 * nbytes + 1 taken bytes. Returns the step of the last byte cycle. */
static long cframe(const uint8_t *tx, int nbytes, uint8_t *rx, int end) {
  long last = -1;
  int i, b;
  g_c_frame_start = 1;
  g_c_tx_load = 1;
  b = cstep();
  if (rx) rx[0] = (uint8_t)b;
  for (i = 0; i < nbytes; i++) {
    cidle(12);
    g_c_tx_load = 1;
    b = cstep();
    if (rx) rx[i + 1] = (uint8_t)b;
    g_c_rx_valid = 1;
    g_c_rx_byte = tx[i];
    last = g_cyc;
    if (end == 1 && i == nbytes - 1) {
      g_c_frame_end = 1;
      cstep();
      cidle(4);
      return last;
    }
    cstep();
  }
  cidle(5);
  if (end == 2) {
    g_c_frame_error = 1;
  } else {
    g_c_frame_end = 1;
  }
  cstep();
  cidle(4);
  return last;
}

static long ccmd1(uint8_t c) { return cframe(&c, 1, NULL, 0); }

static void cwrite(int addr, uint32_t w) {
  uint8_t tx[5] = {0x10, (uint8_t)addr, (uint8_t)(w >> 16), (uint8_t)(w >> 8), (uint8_t)w};
  cframe(tx, 5, NULL, 0);
}

static int cstatus(uint8_t *st) {
  uint8_t tx[12] = {0x20}, rx[13];
  cframe(tx, 12, rx, 0);
  memcpy(st, rx + 2, 10);
  check_eq(rx[0], rx[1], "cmd: summary in bytes 0 and 1");
  return rx[0];
}

static void test_cmd_entry(void) {
  uint8_t tx[6] = {0x01}, rx[13], st[10];
  long k, before;
  int sum;
  elver_model_init(16, 16, 2, 750);
  g_spi_pins_seen = 0;
  creset();
  cframe(tx, 6, rx, 0);
  check(rx[0] == 0 && rx[1] == 0 && rx[2] == 0x45 && rx[3] == 0x53 && rx[4] == 0x01 && rx[5] == 0x00,
        "cmd: READ_ID bytes");

  /* RUN acts in its byte cycle: running_o and CAL_EN on the next edge */
  cwrite(0, 0x900003);
  cwrite(1, 0x900000);
  k = ccmd1(0x30);
  check(pin(k - 1, ELVER_PIN_RUNNING) == 0 && pin(k, ELVER_PIN_RUNNING) == 1 &&
            pin(k, ELVER_PIN_DAC_CAL_EN) == 1,
        "cmd: RUN byte cycle passed to step k: instruction 0 issues on edge k");
  check(pin(k + 1, ELVER_PIN_RUNNING) == 0 && pin(k + 1, ELVER_PIN_DAC_CAL_EN) == 0, "cmd: HALT on edge k+1");
  sum = cstatus(st);
  check(sum == 0x40 && st[0] == 2 && st[3] == 0, "cmd: DONE, no flags");

  /* refused: COLLISION on the edge of the pulse's cycle, summary bit 0 */
  before = elver_model_flags();
  g_c_refused = 1;
  cstep();
  check(before == 0 && elver_model_flags() == 0x80, "cmd: refused sets COLLISION on its edge");
  check_eq(elver_model_tx_byte() & 1, 1, "cmd: COLLISION in the summary bit 0");
  sum = cstatus(st);
  check(st[3] == 0x80 && (sum & 1) == 1, "cmd: COLLISION in status byte 3 bit 7");
  ccmd1(0x60);
  check_eq(elver_model_flags(), 0, "cmd: CLEAR_FLAGS clears COLLISION");
  /* refused in the byte cycle of CLEAR_FLAGS: the flag stays set */
  g_c_frame_start = 1;
  g_c_tx_load = 1;
  cstep();
  cidle(12);
  g_c_tx_load = 1;
  cstep();
  g_c_rx_valid = 1;
  g_c_rx_byte = 0x60;
  g_c_refused = 1;
  cstep();
  cidle(3);
  g_c_frame_end = 1;
  cstep();
  check_eq(elver_model_flags(), 0x80, "cmd: refused in the cycle of a clear stays set");
  /* a refused pulse inside a frame leaves the frame alone */
  g_c_refused = 1;
  cstep();
  ccmd1(0x60);
  tx[0] = 0x01;
  g_c_refused = 0;
  cframe(tx, 6, rx, 0);
  check(rx[2] == 0x45 && rx[5] == 0x00, "cmd: READ_ID after refused pulses");

  /* framing: mid-byte end, end at a byte boundary before the command acts */
  ccmd1(0x60);
  tx[0] = 0x10;
  tx[1] = 0x05;
  tx[2] = 0x90;
  tx[3] = 0x00;
  tx[4] = 0x00;
  cframe(tx, 2, NULL, 2);
  cstatus(st);
  check_eq(st[3], 0x10, "cmd: frame_error sets FRAMING");
  ccmd1(0x60);
  cframe(tx, 3, NULL, 0);
  cstatus(st);
  check_eq(st[3], 0x10, "cmd: WRITE_WORD ended after 3 bytes: FRAMING");
  ccmd1(0x60);
  /* the last byte's byte cycle in the cycle of the frame end: it acts */
  cframe(tx, 5, NULL, 1);
  cstatus(st);
  check_eq(st[3], 0x00, "cmd: last byte cycle with frame end: no FRAMING");
  {
    uint8_t rd[6] = {0x11, 0x05, 0, 0, 0, 0};
    cframe(rd, 6, rx, 0);
    check_eq(((uint32_t)rx[3] << 16) | ((uint32_t)rx[4] << 8) | rx[5], 0x900000,
             "cmd: the word written in the cycle of the frame end");
  }
  check_eq(g_spi_pins_seen, 0, "cmd: MISO and MISO_OE stay 0");
}

/* ------------------------------------------------ companion hook cases */

/* The step that a frame started now passes byte i's byte cycle to: the
 * start step, then 14 steps a byte (cframe). */
static long crx_step(int i) { return g_cyc + 14L * (i + 1); }

static long cload_time(uint32_t coarse, uint32_t fine) {
  uint8_t tx[7] = {0x40, (uint8_t)(coarse >> 24), (uint8_t)(coarse >> 16), (uint8_t)(coarse >> 8),
                   (uint8_t)coarse, (uint8_t)(fine >> 8), (uint8_t)fine};
  return cframe(tx, 7, NULL, 0);
}

static uint32_t cread_word(int addr) {
  uint8_t tx[6] = {0x11, (uint8_t)addr, 0, 0, 0, 0}, rx[7];
  cframe(tx, 6, rx, 0);
  return ((uint32_t)rx[3] << 16) | ((uint32_t)rx[4] << 8) | rx[5];
}

static int cpin(long k, int bit) { return pin(k, bit); }

/* External stop request (section 17): STOPPED on the edge after a cycle in
 * which it is high while RUNNING, every ABORT rule, ABORT wins. */
static void test_hook_ext_stop(void) {
  uint8_t st[10];
  long k, s;
  int sum, i, ok;
  elver_model_init(16, 16, 2, 750);
  hooks_clear();
  creset();
  cwrite(0, 0x1003E8); /* WAIT 1000 */
  cwrite(1, 0x900000); /* HALT */
  /* request high in cycle k+9: running until edge k+9, safe on k+10 */
  k = crx_step(0);
  g_h_stop_from = k + 10;
  g_h_stop_to = k + 11;
  check_eq(ccmd1(0x30), k, "ext stop: RUN byte cycle at the predicted step");
  check(cpin(k, ELVER_PIN_RUNNING) && cpin(k + 9, ELVER_PIN_RUNNING), "ext stop: running before the request");
  check_eq(cpin(k + 10, ELVER_PIN_RUNNING), 0, "ext stop: running_o low on the edge after the request");
  check_eq(g_cinfo[k + 9][4], 1, "ext stop: RUNNING in the request cycle");
  check_eq(g_cinfo[k + 10][4], 5, "ext stop: state STOPPED on that edge");
  check_eq(cpin(k + 10, ELVER_PIN_ERROR), 0, "ext stop: error_o stays low");
  sum = cstatus(st);
  check(st[0] == 5 && st[1] == 0 && st[2] == 0 && (sum >> 5) == 5, "ext stop: status and summary state 5, no error");

  /* RUN decoded in the cycle after the stop edge: BUSY, still STOPPED */
  ccmd1(0x60);
  ccmd1(0x30);
  k = crx_step(0);
  s = k - 1;
  g_h_stop_from = k - 1;
  g_h_stop_to = k;
  ccmd1(0x30);
  /* the first RUN above ran the program again; the request in cycle k-2 stopped it on edge s */
  check_eq(g_cinfo[s][4], 5, "ext stop: stopped on edge s");
  check_eq(cpin(k, ELVER_PIN_RUNNING), 0, "ext stop: RUN in the cycle after the stop edge does not start");
  check_eq(g_cinfo[k][5] & 0x20, 0x20, "ext stop: that RUN sets BUSY");
  ccmd1(0x60);

  /* high while not running: no effect; held high: stops one edge after the first issue edge */
  cwrite(0, 0x900003); /* CAL on */
  cwrite(1, 0x100064); /* WAIT 100 */
  cwrite(2, 0x900000);
  k = crx_step(0);
  g_h_stop_from = k - 200;
  g_h_stop_to = k + 300;
  ok = 1;
  for (i = 0; i < 150; i++) {
    cstep();
    ok &= g_cinfo[g_cyc - 1][4] == 5;
  }
  check(ok, "ext stop: high while STOPPED changes nothing");
  k = crx_step(0);
  ccmd1(0x30);
  check(cpin(k, ELVER_PIN_RUNNING) && cpin(k, ELVER_PIN_DAC_CAL_EN), "ext stop held: instruction 0 issues");
  check(!cpin(k + 1, ELVER_PIN_RUNNING) && !cpin(k + 1, ELVER_PIN_DAC_CAL_EN) && g_cinfo[k + 1][4] == 5,
        "ext stop held: safe and STOPPED one edge after the issue edge");
  hooks_clear();
  cidle(300);

  /* ABORT decoded in the same cycle wins: ABORTED */
  cwrite(0, 0x1003E8);
  cwrite(1, 0x900000);
  ccmd1(0x30);
  k = crx_step(0);
  g_h_stop_from = k;
  g_h_stop_to = k + 1;
  ccmd1(0x31);
  check(cpin(k - 1, ELVER_PIN_RUNNING) && !cpin(k, ELVER_PIN_RUNNING), "ext stop and ABORT: stop on the same edge");
  check_eq(g_cinfo[k][4], 4, "ext stop and ABORT in one cycle: ABORTED");
  hooks_clear();

  /* TSTAMP pair: a stop in the coarse cycle still pushes the fine record */
  cwrite(0, 0x100014); /* WAIT 20 */
  cwrite(1, 0x900001); /* TSTAMP */
  cwrite(2, 0x900000);
  ccmd1(0x61);
  k = crx_step(0);
  g_h_stop_from = k + 22; /* cycle k+21: TSTAMP's coarse push */
  g_h_stop_to = k + 23;
  g_npush = 0;
  ccmd1(0x30);
  cidle(40);
  check(g_npush == 2 && g_push[0].cyc == k + 21 && g_push[0].pair == 1 && g_push[1].cyc == k + 22 &&
            g_push[1].pair == 2 && g_push[1].tag == 13,
        "ext stop in the coarse cycle: the fine record follows in the next cycle");
  check(cpin(k + 21, ELVER_PIN_RUNNING) && !cpin(k + 22, ELVER_PIN_RUNNING) && g_cinfo[k + 22][4] == 5,
        "ext stop in the coarse cycle: STOPPED on the next edge");
  check_eq(elver_model_fifo_level(), 2, "ext stop in the coarse cycle: both records kept");
  /* a stop in the fine cycle, the one in which HALT is decided: STOPPED wins over DONE */
  ccmd1(0x61);
  k = crx_step(0);
  g_h_stop_from = k + 23;
  g_h_stop_to = k + 24;
  g_npush = 0;
  ccmd1(0x30);
  cidle(40);
  check(g_npush == 2 && g_push[1].cyc == k + 22, "ext stop in the fine cycle: the pair as usual");
  check(cpin(k + 22, ELVER_PIN_RUNNING) && !cpin(k + 23, ELVER_PIN_RUNNING) && g_cinfo[k + 23][4] == 5,
        "ext stop in the cycle that decides HALT: STOPPED, not DONE");
  hooks_clear();

  /* SAMPLE: a stop in the cycle before its push cycle pushes nothing; a
   * stop in the push cycle keeps the record */
  cwrite(0, 0x400001); /* SEL CH1 */
  cwrite(1, 0x500000); /* SAMPLE: issues k+1, push in cycle k+17 */
  cwrite(2, 0x900000);
  ccmd1(0x61);
  k = crx_step(0);
  g_h_stop_from = k + 17;
  g_h_stop_to = k + 18;
  g_npush = 0;
  ccmd1(0x30);
  cidle(40);
  check(g_npush == 0 && !cpin(k + 17, ELVER_PIN_RUNNING) && g_cinfo[k + 17][4] == 5 &&
            cpin(k + 17, ELVER_PIN_OEB_CH_LSB + 1),
        "ext stop cuts a SAMPLE: no record, OE high, STOPPED");
  k = crx_step(0);
  g_h_stop_from = k + 18;
  g_h_stop_to = k + 19;
  g_npush = 0;
  ccmd1(0x30);
  cidle(40);
  check(g_npush == 1 && g_push[0].cyc == k + 17 && g_push[0].tag == 1, "ext stop in the push cycle: the record is pushed");
  check_eq(g_cinfo[k + 18][4], 5, "ext stop in the cycle that decides HALT after SAMPLE: STOPPED");
  hooks_clear();
  cidle(4);
}

/* Time-load port (sections 11 and 17): priority host LOAD_TIME, port, tick;
 * host_load; the loaded time at L; WAIT_TIME across a load. */
static void test_hook_tload(void) {
  long t, j, k;
  elver_model_init(16, 16, 2, 750);
  hooks_clear();
  creset();
  t = g_cyc + 5;
  g_h_tload_at = t;
  g_h_tload_coarse = 0x11223344u;
  g_h_tload_fine = 0xABCDu;
  cidle(10);
  check(g_cinfo[t][0] == 0x11223344 && g_cinfo[t][1] == 0xABCD && g_cinfo[t][2] == 0,
        "tload: coarse and fine loaded on the edge, prescaler 0");
  check(g_cinfo[t - 1][0] == 0 && g_cinfo[t + 1][2] == 1, "tload: not before its edge, prescaler counts on");
  cidle(760);
  check(g_cinfo[t + 749][1] == 0xABCD && g_cinfo[t + 749][2] == 749 && g_cinfo[t + 750][1] == 0xABCE &&
            g_cinfo[t + 750][2] == 0,
        "tload: first fine increment FINE_DIV edges after the load");
  /* a port load in the cycle of a due tick: the tick is lost */
  g_h_tload_at = t + 1500; /* cycle t+1499 holds prescaler 749 */
  g_h_tload_coarse = 5;
  g_h_tload_fine = 0x0100;
  while (g_cyc <= t + 1500 + 751) cstep();
  check(g_cinfo[t + 1499][2] == 749 && g_cinfo[t + 1500][1] == 0x0100 && g_cinfo[t + 1500][2] == 0 &&
            g_cinfo[t + 1500][0] == 5,
        "tload on a tick: the load wins, the tick is lost");
  check(g_cinfo[t + 2249][1] == 0x0100 && g_cinfo[t + 2250][1] == 0x0101, "tload on a tick: next tick 750 edges on");
  check_eq(g_cinfo[t + 1500][3], 0, "tload: host_load low without a host LOAD_TIME");

  /* host LOAD_TIME and a port load in one cycle: host wins, host_load high
   * in that cycle only; a port load in the next cycle acts */
  j = crx_step(6);
  g_h_tload_at = j;
  g_h_tload_coarse = 0x77u;
  g_h_tload_fine = 0x7777u;
  check_eq(cload_time(0x01020304u, 0x0506u), j, "tload: host LOAD_TIME byte 6 at the predicted step");
  check(g_cinfo[j][0] == 0x01020304 && g_cinfo[j][1] == 0x0506 && g_cinfo[j][2] == 0,
        "tload and host LOAD_TIME in one cycle: the host value");
  check(g_cinfo[j][3] == 1 && g_cinfo[j - 1][3] == 0 && g_cinfo[j + 1][3] == 0,
        "tload: host_load high for the host load's cycle only");
  j = crx_step(6);
  g_h_tload_at = j + 1;
  g_h_tload_coarse = 0x99u;
  g_h_tload_fine = 0x9999u;
  cload_time(0x0A0B0C0Du, 0x0E0Fu);
  check(g_cinfo[j][0] == 0x0A0B0C0D && g_cinfo[j + 1][0] == 0x99 && g_cinfo[j + 1][1] == 0x9999 &&
            g_cinfo[j + 1][2] == 0,
        "tload one cycle after a host load: the port value");
  hooks_clear();

  /* WAIT_TIME 0x2000 from fine 0x1000, then a port load in cycle k+5 */
  cwrite(0, 0x302000);
  cwrite(1, 0x900003); /* CAL on */
  cwrite(2, 0x900000);
  cload_time(0, 0x1000);
  k = crx_step(0);
  g_h_tload_at = k + 6;
  g_h_tload_coarse = 0;
  g_h_tload_fine = 0x3000;
  ccmd1(0x30);
  check(cpin(k + 5, ELVER_PIN_RUNNING) && !cpin(k + 6, ELVER_PIN_DAC_CAL_EN) && cpin(k + 7, ELVER_PIN_DAC_CAL_EN),
        "WAIT_TIME jumped past by the port: ends in cycle L, next issues on L+1");
  check((g_cinfo[k + 6][5] & 0x02) == 0 && (g_cinfo[k + 7][5] & 0x02) == 0x02,
        "WAIT_TIME jumped past by the port: LATE on L+1");
  check_eq(g_cinfo[k + 8][4], 2, "WAIT_TIME jumped past by the port: HALT on L+2");
  ccmd1(0x60);
  /* the same jump by a host LOAD_TIME: ends without LATE */
  cload_time(0, 0x1000);
  ccmd1(0x30);
  j = cload_time(0, 0x3000);
  check(cpin(j - 1, ELVER_PIN_RUNNING) && !cpin(j, ELVER_PIN_DAC_CAL_EN) && cpin(j + 1, ELVER_PIN_DAC_CAL_EN),
        "WAIT_TIME jumped past by a host load: ends in cycle L");
  check_eq(g_cinfo[j + 2][5] & 0x02, 0, "WAIT_TIME jumped past by a host load: not LATE");
  /* a port load onto the target: on time, not LATE */
  cload_time(0, 0x1000);
  k = crx_step(0);
  g_h_tload_at = k + 6;
  g_h_tload_fine = 0x2000;
  ccmd1(0x30);
  check(!cpin(k + 6, ELVER_PIN_DAC_CAL_EN) && cpin(k + 7, ELVER_PIN_DAC_CAL_EN) && (g_cinfo[k + 8][5] & 0x02) == 0,
        "WAIT_TIME, port load onto the target: ends in cycle L, not LATE");
  /* a port load short of the target: waits for the match */
  cload_time(0, 0x1000);
  k = crx_step(0);
  g_h_tload_at = k + 6;
  g_h_tload_fine = 0x1FFF;
  ccmd1(0x30);
  while (g_cyc <= k + 760) cstep();
  check(!cpin(k + 756, ELVER_PIN_DAC_CAL_EN) && cpin(k + 757, ELVER_PIN_DAC_CAL_EN) &&
            g_cinfo[k + 756][1] == 0x2000 && (g_cinfo[k + 758][5] & 0x02) == 0,
        "WAIT_TIME, port load short of the target: ends as fine takes the target, not LATE");
  hooks_clear();

  /* an instruction that issues on L records the loaded time */
  cwrite(0, 0x100014); /* WAIT 20 */
  cwrite(1, 0x900001); /* TSTAMP on k+21 */
  cwrite(2, 0x900000);
  ccmd1(0x61);
  k = crx_step(0);
  g_h_tload_at = k + 21;
  g_h_tload_coarse = 0xCAFE0001u;
  g_h_tload_fine = 0x4321u;
  g_npush = 0;
  ccmd1(0x30);
  cidle(40);
  check(g_npush == 2 && g_push[0].cyc == k + 21 && (uint32_t)g_push[0].payload == 0xCAFE0001u &&
            (uint32_t)g_push[1].payload == 0x43210000u,
        "TSTAMP issuing on the load edge: the loaded coarse, fine and prescaler 0");
  hooks_clear();
  cidle(4);
}

/* Memory test (section 17): BUSY for RUN, WRITE_WORD and READ_WORD, RUN also
 * in the two cycles after; the FIFO held empty with OVERFLOW and the dropped
 * count kept; every word unwritten afterwards. */
static void test_hook_mem_test(void) {
  static const uint32_t prog[] = {0x400000, 0xC20046, 0x500000, 0xA00000, 0x900000}; /* 70 SAMPLEs */
  uint8_t st[10];
  long m0, m1, k, w;
  int i, ok;
  elver_model_init(16, 16, 2, 750);
  hooks_clear();
  creset();
  for (i = 0; i < 5; i++) cwrite(i, prog[i]);
  cwrite(10, 0x123456);
  ccmd1(0x30);
  cidle(1300);
  cstatus(st);
  check(st[0] == 2 && st[4] == 64 && st[6] == 6 && (st[3] & 0x08), "mem test setup: FIFO full, 6 dropped, OVERFLOW");
  ccmd1(0x60 + 0); /* CLEAR_FLAGS clears OVERFLOW and the count: make them again */
  ccmd1(0x61);
  ccmd1(0x30);
  cidle(1300);
  m0 = g_cyc + 5;
  g_h_mtest_from = m0;
  g_h_mtest_to = m0 + 1000;
  cidle(6);
  check(cpin(m0 - 1, ELVER_PIN_CAP_AVAIL) && !cpin(m0, ELVER_PIN_CAP_AVAIL) && elver_model_fifo_level() == 0,
        "mem test: FIFO empty on the edge after the first test cycle");
  check_eq(elver_model_flags() & 0x08, 0x08, "mem test: OVERFLOW kept");
  cstatus(st);
  check(st[4] == 0 && st[6] == 6 && (st[3] & 0x08), "mem test: level 0, dropped count and OVERFLOW kept");
  cwrite(11, 0x900000);
  check_eq(elver_model_flags() & 0x20, 0x20, "mem test: WRITE_WORD refused with BUSY");
  ccmd1(0x60);
  check_eq(cread_word(10), 0, "mem test: READ_WORD reads 0");
  check_eq(elver_model_flags() & 0x20, 0x20, "mem test: READ_WORD refused with BUSY");
  ccmd1(0x60);
  k = crx_step(0);
  ccmd1(0x30);
  check(!cpin(k, ELVER_PIN_RUNNING) && (g_cinfo[k][5] & 0x20) && g_cinfo[k][4] == 2,
        "mem test: RUN refused with BUSY, state kept");
  /* the last test cycle is m1-2; a RUN decoded in cycle m1-1 is refused */
  ccmd1(0x60);
  k = crx_step(0);
  m1 = k;
  g_h_mtest_to = m1;
  ccmd1(0x30);
  check(!cpin(k, ELVER_PIN_RUNNING) && (g_cinfo[k][5] & 0x20) && g_cinfo[k][4] == 2,
        "mem test: RUN in the cycle after memory test refused with BUSY");
  ccmd1(0x60);
  /* a RUN decoded in the second cycle after the test is refused too */
  k = crx_step(0);
  g_h_mtest_from = k - 100;
  g_h_mtest_to = k - 1;
  ccmd1(0x30);
  check(!cpin(k, ELVER_PIN_RUNNING) && (g_cinfo[k][5] & 0x20) && g_cinfo[k][4] == 2,
        "mem test: RUN in the second cycle after memory test refused with BUSY");
  ccmd1(0x60);
  /* a RUN one cycle later starts, and halts at once: word 0 unwritten */
  k = crx_step(0);
  g_h_mtest_from = k - 100;
  g_h_mtest_to = k - 2;
  ccmd1(0x30);
  check(g_cinfo[k][4] == 3 && !cpin(k, ELVER_PIN_RUNNING) && cpin(k, ELVER_PIN_ERROR) && (g_cinfo[k][5] & 0x20) == 0,
        "mem test: RUN three cycles after accepted, ERROR");
  cstatus(st);
  check(st[1] == 4 && st[2] == 0, "mem test: UNWRITTEN at PC 0 after the test");
  check_eq(cread_word(10), 0, "mem test: a word written before the test reads 0");

  /* a write in the cycle before memory test: accepted, then lost; a write
   * whose byte cycle is a test cycle: BUSY */
  ccmd1(0x60);
  w = crx_step(4);
  g_h_mtest_from = w + 1;
  g_h_mtest_to = w + 20;
  cwrite(12, 0x900000);
  check_eq(g_cinfo[w][5] & 0x20, 0, "mem test: write before the first test cycle not refused");
  check_eq(cread_word(12), 0, "mem test: that write is lost with the rest of the memory");
  w = crx_step(4);
  g_h_mtest_from = w;
  g_h_mtest_to = w + 20;
  cwrite(12, 0x900000);
  check_eq(g_cinfo[w][5] & 0x20, 0x20, "mem test: write in the first test cycle refused with BUSY");
  hooks_clear();
  ccmd1(0x60);
  cwrite(12, 0x900000);
  check_eq(cread_word(12), 0x900000, "mem test: a write after the test is kept");
  cwrite(0, 0x900000);
  ccmd1(0x30);
  cidle(4);
  ok = elver_model_state() == 2;
  check(ok, "mem test: program written after the test runs to DONE");
}

/* ------------------------------------ memory test against a STREAM frame */

/* Memory test while a STREAM frame runs (sections 8, 12 "Streaming" and 17):
 * a flush removes the taken record with the rest of the FIFO; it is neither
 * committed nor rewound later, a take in the flush cycle holds nothing, the
 * bytes already latched still go out (the record in progress is sent whole)
 * and each later record is the head at its first byte, or all zero. The
 * FIFO's contents are the pushes it accepted, in order (section 8: the first
 * 64 of a burst with no commit, the rest dropped); each record is sent as
 * tag and flags, then the payload MSB first (section 8, record format). */

/* Frame offsets of cframe: byte j (j >= 1) is loaded at the step s0 + 14j - 1
 * after the frame start step s0; the frame end of an nbytes frame is at
 * s0 + 14 nbytes + 6. */
static long mts_load_off(int j) { return j == 0 ? 0 : 14L * j - 1; }
static long mts_end_off(int nbytes) { return 14L * nbytes + 6; }

/* Bus value that changes on every step, so that every sample differs. */
static void cidle_ramp(int n) {
  while (n-- > 0) {
    g_adc = (int)((g_cyc * 3 + 1) & 0x3FFF);
    cstep();
  }
}

/* The five bytes of the record of push i as the FIFO sends it: VALID set,
 * DROPPED clear (no record was dropped just before any of those checked). */
static void mts_rec(int i, uint8_t *out) {
  uint32_t p = (uint32_t)g_push[i].payload;
  out[0] = (uint8_t)((g_push[i].tag << 4) | 0x08);
  out[1] = (uint8_t)(p >> 24);
  out[2] = (uint8_t)(p >> 16);
  out[3] = (uint8_t)(p >> 8);
  out[4] = (uint8_t)p;
}

/* rx[at .. at+n-1] are the first n bytes of the record of push i. */
static void mts_check_rec(const char *name, const uint8_t *rx, int at, int i, int n, const char *what) {
  uint8_t want[5];
  char msg[160];
  int b, ok = 1;
  mts_rec(i, want);
  for (b = 0; b < n; b++) ok &= rx[at + b] == want[b];
  if (!ok) {
    printf("  %s: bytes %d..%d:", name, at, at + n - 1);
    for (b = 0; b < n; b++) printf(" %02x/%02x", rx[at + b], want[b]);
    printf(" (got/expected)\n");
  }
  snprintf(msg, sizeof msg, "%s: %s", name, what);
  check(ok, msg);
}

static void mts_check_zero(const char *name, const uint8_t *rx, int from, int to, const char *what) {
  char msg[160];
  int b, ok = 1;
  for (b = from; b <= to; b++) ok &= rx[b] == 0;
  snprintf(msg, sizeof msg, "%s: %s", name, what);
  check(ok, msg);
}

/* A full FIFO of distinct records: LOOP 9 { SEL CH0; SAMPLE; ... SEL CH7;
 * SAMPLE }; HALT pushes 72 records with tags 0..7 in turn; the first 64 are
 * accepted, 8 dropped: level 64, OVERFLOW, dropped count 8 (section 8). */
static void mts_setup(const char *name) {
  uint8_t st[10];
  char msg[160];
  int i, ok = 1;
  elver_model_init(16, 16, 2, 750);
  hooks_clear();
  creset();
  cwrite(0, 0xD10009); /* LOOP k = 17, n = 9 */
  for (i = 0; i < 8; i++) {
    cwrite(1 + 2 * i, 0x400000u | (uint32_t)i); /* SEL CHi */
    cwrite(2 + 2 * i, 0x500000);                /* SAMPLE */
  }
  cwrite(17, 0xA00000); /* ENDLOOP */
  cwrite(18, 0x900000); /* HALT */
  g_npush = 0;
  ccmd1(0x30);
  cidle_ramp(1400);
  for (i = 0; i < 72 && i < g_npush; i++) ok &= g_push[i].tag == i % 8 && g_push[i].pair == 0;
  snprintf(msg, sizeof msg, "%s: setup pushes 72 records, tags CH0..CH7 in turn", name);
  check(ok && g_npush == 72, msg);
  cstatus(st);
  snprintf(msg, sizeof msg, "%s: setup DONE, level 64, OVERFLOW, dropped count 8", name);
  check(st[0] == 2 && st[4] == 64 && st[3] == 0x08 && st[5] == 0 && st[6] == 8, msg);
}

/* One STREAM frame of nbytes bytes (rx gets nbytes + 1 bytes); memory test
 * from the step s0 + from_off for len steps, s0 the frame's start step.
 * Checks cap_avail: high in the first test cycle, low from the edge after it
 * to the end of the frame and of the test (nothing can be pushed: the
 * program ended before the test, section 17). */
static void mts_stream(const char *name, uint8_t *rx, int nbytes, long from_off, long len) {
  uint8_t tx[64];
  char msg[160];
  long s0 = g_cyc, from, k;
  int ok = 1;
  memset(tx, 0, sizeof tx);
  tx[0] = 0x50;
  from = s0 + from_off;
  g_h_mtest_from = from;
  g_h_mtest_to = from + len;
  cframe(tx, nbytes, rx, 0);
  while (g_cyc < g_h_mtest_to + 5) cstep();
  for (k = from; k < g_cyc; k++) ok &= !cpin(k, ELVER_PIN_CAP_AVAIL);
  snprintf(msg, sizeof msg, "%s: cap_avail high in the first test cycle, low from its edge on", name);
  check(cpin(from - 1, ELVER_PIN_CAP_AVAIL) && ok, msg);
  hooks_clear();
}

/* After the test: level 0 with OVERFLOW and the dropped count kept; the next
 * stream is all zero (no flushed record is rewound or repeated); a program
 * loaded after the test (every word unwritten, section 17) pushes HK0..HK3
 * samples and a TSTAMP pair, and a stream sends exactly those six, the first
 * without DROPPED (the flush cleared the mark), then all zero. */
static void mts_after(const char *name) {
  static const uint32_t prog[] = {0x400008, 0x500000, 0x400009, 0x500000, 0x40000A,
                                  0x500000, 0x40000B, 0x500000, 0x900001, 0x900000};
  uint8_t st[10], rx[64], tx[64];
  char msg[160];
  int i, base, ok = 1;
  cstatus(st);
  snprintf(msg, sizeof msg, "%s: after the test DONE, level 0, OVERFLOW and dropped count 8 kept", name);
  check(st[0] == 2 && st[4] == 0 && st[3] == 0x08 && st[5] == 0 && st[6] == 8, msg);
  memset(tx, 0, sizeof tx);
  tx[0] = 0x50;
  cframe(tx, 12, rx, 0);
  mts_check_zero(name, rx, 2, 12, "next stream all zero: nothing rewound, no flushed record again");
  for (i = 0; i < 10; i++) cwrite(i, prog[i]);
  base = g_npush;
  ccmd1(0x30);
  cidle_ramp(200);
  for (i = 0; i < 6 && base + i < g_npush; i++)
    ok &= g_push[base + i].tag == 8 + i && g_push[base + i].pair == (i < 4 ? 0 : i - 3);
  snprintf(msg, sizeof msg, "%s: program after the test pushes HK0..HK3 and a TSTAMP pair", name);
  check(ok && g_npush - base == 6, msg);
  if (g_npush - base != 6) return;
  cframe(tx, 42, rx, 0);
  for (i = 0; i < 6; i++) mts_check_rec(name, rx, 2 + 5 * i, base + i, 5, "later stream: the records pushed after the test, in order");
  mts_check_zero(name, rx, 32, 42, "later stream: then all zero");
  cstatus(st);
  snprintf(msg, sizeof msg, "%s: later stream committed every record, dropped count 8 kept", name);
  check(st[4] == 0 && st[3] == 0x08 && st[6] == 8, msg);
}

/* Each case runs with a test of len cycles: a short one, over before the next
 * record boundary of the frame (a take kept across the flush would commit or
 * rewind there, in a cycle that is not a flush), and one that lasts over the
 * loads of later first bytes while the frame goes on sending.
 *
 * (a) Take in the flush cycle: the first test cycle is the cycle that loads
 * the frame's first record byte (byte 2). The head is latched and sent whole,
 * but not held: nothing is committed at byte 7, which finds the FIFO empty. */
static void test_mtest_stream_take(long len) {
  char name[64];
  uint8_t rx[64];
  snprintf(name, sizeof name, "mtest stream take, %ld-cycle test", len);
  mts_setup(name);
  mts_stream(name, rx, 27, mts_load_off(2), len);
  mts_check_rec(name, rx, 2, 0, 5, "the head taken in the flush cycle is sent whole");
  mts_check_zero(name, rx, 7, 27, "every later record of the frame all zero");
  mts_after(name);
}

/* (b) A record held mid-record: the test starts between the loads of bytes
 * 9 and 10 (record 1 taken at byte 7, record 0 committed there); record 1 is
 * sent whole, and byte 12 commits nothing and takes nothing. */
static void test_mtest_stream_held(long len) {
  char name[64];
  uint8_t rx[64];
  snprintf(name, sizeof name, "mtest stream held, %ld-cycle test", len);
  mts_setup(name);
  mts_stream(name, rx, 27, mts_load_off(9) + 6, len);
  mts_check_rec(name, rx, 2, 0, 5, "record 0 sent");
  mts_check_rec(name, rx, 7, 1, 5, "record 1, in progress at the flush, sent whole");
  mts_check_zero(name, rx, 12, 27, "every later record of the frame all zero");
  mts_after(name);
}

/* (c) Commit in the flush cycle: the first test cycle loads byte 12, which
 * commits record 1 and takes record 2; record 2 is sent whole, not held. */
static void test_mtest_stream_commit(long len) {
  char name[64];
  uint8_t rx[64];
  snprintf(name, sizeof name, "mtest stream commit, %ld-cycle test", len);
  mts_setup(name);
  mts_stream(name, rx, 27, mts_load_off(12), len);
  mts_check_rec(name, rx, 2, 0, 5, "record 0 sent");
  mts_check_rec(name, rx, 7, 1, 5, "record 1 sent");
  mts_check_rec(name, rx, 12, 2, 5, "record 2, taken in the flush cycle, sent whole");
  mts_check_zero(name, rx, 17, 27, "every later record of the frame all zero");
  mts_after(name);
}

/* (d) Rewind in the flush cycle: a frame of 10 bytes ends with record 1 taken
 * (bytes 7..10 loaded); the frame end is the first test cycle. Record 1 is
 * neither committed nor rewound: the next stream does not send it again. */
static void test_mtest_stream_rewind(long len) {
  char name[64];
  uint8_t rx[64];
  snprintf(name, sizeof name, "mtest stream rewind, %ld-cycle test", len);
  mts_setup(name);
  mts_stream(name, rx, 10, mts_end_off(10), len);
  mts_check_rec(name, rx, 2, 0, 5, "record 0 sent");
  mts_check_rec(name, rx, 7, 1, 4, "record 1 loaded up to its fourth byte");
  mts_after(name);
}

/* (d) after a commit: a frame of 12 bytes ends right after record 1's last
 * byte, so byte 12 has committed record 1 and taken record 2; the frame end,
 * which would rewind record 2, is the first test cycle. */
static void test_mtest_stream_rewind_next(long len) {
  char name[64];
  uint8_t rx[64];
  snprintf(name, sizeof name, "mtest stream rewind next, %ld-cycle test", len);
  mts_setup(name);
  mts_stream(name, rx, 12, mts_end_off(12), len);
  mts_check_rec(name, rx, 2, 0, 5, "record 0 sent");
  mts_check_rec(name, rx, 7, 1, 5, "record 1 sent");
  mts_check_rec(name, rx, 12, 2, 1, "record 2's first byte loaded");
  mts_after(name);
}

/* Parameters outside the specification's ranges abort elver_model_init. */
static int init_aborts(int conv, int len, int div, int fine_div) {
  pid_t pid;
  int status;
  fflush(stdout);
  pid = fork();
  if (pid < 0) return -1;
  if (pid == 0) {
    freopen("/dev/null", "w", stderr);
    elver_model_init(conv, len, div, fine_div);
    _exit(0);
  }
  if (waitpid(pid, &status, 0) != pid) return -1;
  return WIFSIGNALED(status) && WTERMSIG(status) == SIGABRT;
}

static void test_init_ranges(void) {
  static const int bad[][4] = {{2, 16, 2, 750},  {3, 16, 2, 750},  {5, 16, 2, 750},   {66, 16, 2, 750},
                               {16, 7, 2, 750},  {16, 21, 2, 750}, {16, 16, 0, 750},  {16, 16, 3, 750},
                               {16, 16, 18, 750}, {16, 16, 2, 1},  {16, 16, 2, 1025}};
  static const int good[][4] = {{4, 8, 2, 2}, {64, 20, 16, 1024}, {8, 20, 4, 750}, {16, 12, 2, 5}};
  unsigned i;
  int ok = 1;
  for (i = 0; i < sizeof bad / sizeof bad[0]; i++) {
    if (init_aborts(bad[i][0], bad[i][1], bad[i][2], bad[i][3]) != 1) {
      printf("  init(%d, %d, %d, %d) did not abort\n", bad[i][0], bad[i][1], bad[i][2], bad[i][3]);
      ok = 0;
    }
  }
  check(ok, "init: every value outside the specification's ranges aborts");
  ok = 1;
  for (i = 0; i < sizeof good / sizeof good[0]; i++) {
    if (init_aborts(good[i][0], good[i][1], good[i][2], good[i][3]) != 0) {
      printf("  init(%d, %d, %d, %d) aborted\n", good[i][0], good[i][1], good[i][2], good[i][3]);
      ok = 0;
    }
  }
  check(ok, "init: range limits and the regression sets are accepted");
}

static void begin_phase(int conv, int len, int div, int fine_div) {
  elver_model_init(conv, len, div, fine_div);
  g_rst = 1;
  g_sck = 0;
  g_cs = 1;
  g_mosi = 0;
  g_trig = 0;
  g_adc = 0;
  g_phase_start = g_cyc;
}

int main(void) {
  begin_phase(16, 16, 2, 750);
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
  replay_cmd(g_phase_start, g_cyc, 16, 16, 2, 750, "defaults");

  begin_phase(8, 20, 4, 750);
  test_params_a();
  replay_cmd(g_phase_start, g_cyc, 8, 20, 4, 750, "set A");

  begin_phase(16, 12, 2, 5);
  test_params_b();
  replay_cmd(g_phase_start, g_cyc, 16, 12, 2, 5, "set B");

  test_cmd_entry();
  test_hook_ext_stop();
  test_hook_tload();
  test_hook_mem_test();
  /* a test that ends before the next record boundary, then one that lasts
   * over the loads of later first bytes */
  test_mtest_stream_take(1);
  test_mtest_stream_take(100);
  test_mtest_stream_held(3);
  test_mtest_stream_held(60);
  test_mtest_stream_commit(1);
  test_mtest_stream_commit(100);
  test_mtest_stream_rewind(1);
  test_mtest_stream_rewind(50);
  test_mtest_stream_rewind_next(1);
  test_mtest_stream_rewind_next(50);
  test_init_ranges();
  printf("%d passed, %d failed (%ld steps)\n", g_pass, g_fail, g_cyc);
  return g_fail ? 1 : 0;
}
