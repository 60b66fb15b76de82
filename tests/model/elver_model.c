/* C reference model of elver-seq: every flop the pins can reveal, stepped once
 * per core clock edge, as an SPI layer and a host command layer that meet at
 * the command port. Written from the specification only; each step first
 * evaluates the cycle before the edge from registered state, then updates all
 * registers as the edge does. */
#include "elver_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define PROG_DEPTH 64
#define CAP_DEPTH 64
#define SAMPLE_MASK 0x3FFFu
#define COUNT_MAX 0xFFFFu

enum { ST_IDLE = 0, ST_RUNNING = 1, ST_DONE = 2, ST_ERROR = 3, ST_ABORTED = 4, ST_STOPPED = 5 };

enum {
  ERR_NONE = 0,
  ERR_ILLEGAL = 1,
  ERR_LOOP_DEPTH = 2,
  ERR_STRUCT = 3,
  ERR_UNWRITTEN = 4,
  ERR_PC_OVERFLOW = 5,
  ERR_NO_SOURCE = 6
};

enum {
  OP_NONE = 0,
  OP_WAIT,
  OP_WAIT_TRIG,
  OP_WAIT_TIME,
  OP_SEL,
  OP_SAMPLE,
  OP_DACW,
  OP_CMPW,
  OP_CMPW_HI,
  OP_HALT,
  OP_TSTAMP,
  OP_CAL_OFF,
  OP_CAL_ON,
  OP_LOOP,
  OP_ENDLOOP,
  OP_BAD
};

enum {
  CMD_NOP = 0x00,
  CMD_READ_ID = 0x01,
  CMD_WRITE_WORD = 0x10,
  CMD_READ_WORD = 0x11,
  CMD_READ_STATUS = 0x20,
  CMD_READ_TIME = 0x21,
  CMD_RUN = 0x30,
  CMD_ABORT = 0x31,
  CMD_LOAD_TIME = 0x40,
  CMD_STREAM = 0x50,
  CMD_CLEAR_FLAGS = 0x60,
  CMD_CLEAR_FIFO = 0x61
};

/* Parameters of the design under test, fixed by elver_model_init. */
typedef struct {
  uint32_t conv_cycles, dac_frame_len, dac_div, fine_div;
  uint32_t dac_half;       /* DAC_DIV / 2 */
  uint32_t dac_cycles;     /* cycles a DACW occupies X */
  uint32_t dac_sync_rise;  /* frame offset at which SYNC returns high */
} params_t;

static params_t g_par;

enum {
  FLAG_FAIL = 1u << 0,
  FLAG_LATE = 1u << 1,
  FLAG_TRIG_TIMEOUT = 1u << 2,
  FLAG_OVERFLOW = 1u << 3,
  FLAG_FRAMING = 1u << 4,
  FLAG_BUSY = 1u << 5,
  FLAG_BAD_CMD = 1u << 6,
  FLAG_COLLISION = 1u << 7
};

/* The command port (elver_cmd_if) as the host controller sees it in one
 * cycle. */
typedef struct {
  int frame_start, tx_load, rx_valid, frame_end, frame_error, refused;
  uint8_t rx_byte;
} cmd_port_t;

#define SRC_NONE 15u
#define OEB_ALL_HIGH 0x1FFu
#define TAG_TS_COARSE 12u
#define TAG_TS_FINE 13u
#define REC_VALID (1ull << 35)
#define REC_DROPPED (1ull << 34)

/* Fate of the second record of a TSTAMP pair, decided at the first push. */
enum { PAIR_ACCEPT = 0, PAIR_DROP = 1, PAIR_DISCARD = 2 };

typedef struct {
  int op;
  uint32_t field;
  int pc;
  int err;
} instr_t;

typedef struct {
  /* two-flop synchronizers and edge-detect flops */
  uint8_t sck_meta, sck_sync, cs_meta, cs_sync, mosi_meta, mosi_sync;
  uint8_t trig_meta, trig_sync;
  uint8_t sck_prev, cs_prev, trig_prev;

  /* SPI bit engine */
  uint8_t in_frame, bit_cnt, rx_shift, tx_cur, miso;
  uint8_t rx_valid, rx_byte;

  /* host controller */
  int byte_cnt;      /* complete bytes of the current frame */
  uint8_t cmd;       /* byte 0 of the current frame */
  uint8_t pending;   /* command not yet acted on */
  uint8_t payload[6];
  uint8_t resp[10];  /* snapshot or read data of the current frame */
  uint8_t stream_pos;  /* record byte loaded next */
  uint8_t stream_taken;  /* a taken record not yet committed */
  uint64_t stream_rec;
  uint8_t host_flags;  /* FRAMING, BUSY, BAD_CMD, COLLISION */

  /* program memory */
  uint32_t mem[PROG_DEPTH];
  uint64_t written;
  uint64_t endloop;

  /* fetch order walker: the instruction stream exec sees */
  int w_addr, w_depth, w_prev_cmpw;
  int w_start[2], w_end[2];
  uint32_t w_count[2];

  /* exec */
  int state;
  uint8_t stop_recent;
  int err_code, err_pc;
  uint8_t run_flags; /* FAIL, LATE, TRIG_TIMEOUT */
  uint32_t fail_count;
  uint8_t first_fail_valid;
  int first_fail_pc;
  uint32_t last_sample;
  uint32_t cur_src;
  int x_op;
  uint32_t x_t, x_field;
  int x_pc;
  uint32_t x_src, x_fine;
  uint32_t ts_coarse, ts_fine, ts_presc;
  uint8_t ts_fine_after_abort;
  uint32_t cmp_lo;
  int cmp_pc;
  uint8_t cal_en;

  /* ADC port */
  uint32_t oeb;     /* [7:0] channels, [8] housekeeping, active low */
  uint32_t hk_sel;
  uint32_t oe_pend; /* source whose enable falls on the next edge */
  uint32_t capture;

  /* time base */
  uint32_t presc, fine, coarse;

  /* capture FIFO */
  uint64_t rec[CAP_DEPTH];
  uint32_t wr_ptr, rd_ptr, cm_ptr, wr_ptr_vis;
  uint8_t drop_pending, overflow, pair_fate;
  uint32_t dropped;

  /* push requested in the cycle after the last edge */
  uint8_t push_valid, push_pair;
  uint32_t push_tag, push_payload;

  /* companion hooks (section 17) */
  uint8_t tload_port_last;  /* the last edge applied a time-load port load */
  uint8_t host_load_last;   /* a host LOAD_TIME acted in the cycle before the last edge */
  uint8_t mtest_last;       /* memory test in the cycle before the last edge */
  uint8_t mtest_last2;      /* memory test one cycle earlier still */

  int pins;
} model_t;

/* Companion hook inputs: the values of the cycle before the next edge, kept
 * until the next elver_model_set_hooks (section 17). */
typedef struct {
  int ext_stop, tload, mem_test;
  uint32_t tload_coarse, tload_fine;
} hooks_t;

static model_t g_model;
static hooks_t g_hooks;

static void reset_state(model_t *m) {
  /* Program RAM contents survive reset; the written and ENDLOOP maps do not. */
  uint32_t mem[PROG_DEPTH];
  memcpy(mem, m->mem, sizeof mem);
  memset(m, 0, sizeof *m);
  memcpy(m->mem, mem, sizeof mem);
  m->cs_meta = 1;
  m->cs_sync = 1;
  m->cs_prev = 1;
  m->state = ST_IDLE;
  m->cur_src = SRC_NONE;
  m->oe_pend = SRC_NONE;
  m->oeb = OEB_ALL_HIGH;
}

/* ------------------------------------------------------------ decode */

static int decode_op(uint32_t w) {
  uint32_t major = (w >> 20) & 0xFu;
  if ((w >> 22) == 3u) return OP_LOOP;
  switch (major) {
    case 0x1: return OP_WAIT;
    case 0x2: return OP_WAIT_TRIG;
    case 0x3: return (w & 0xF0000u) ? OP_BAD : OP_WAIT_TIME;
    case 0x4: {
      uint32_t src = w & 0xFu;
      if (w & 0xFFFF0u) return OP_BAD;
      if (src >= 12u && src <= 14u) return OP_BAD;
      return OP_SEL;
    }
    case 0x5: return (w & 0xFFFFEu) ? OP_BAD : OP_SAMPLE;
    case 0x6:
      return (w & 0xFFFFFu & ~((1u << g_par.dac_frame_len) - 1u)) ? OP_BAD : OP_DACW;
    case 0x7: return (w & 0xFC000u) ? OP_BAD : OP_CMPW;
    case 0x8: return (w & 0xFC000u) ? OP_BAD : OP_CMPW_HI;
    case 0x9:
      if (w & 0xFFFF8u) return OP_BAD;
      switch (w & 7u) {
        case 0: return OP_HALT;
        case 1: return OP_TSTAMP;
        case 2: return OP_CAL_OFF;
        case 3: return OP_CAL_ON;
        default: return OP_BAD;
      }
    case 0xA: return (w & 0xFFFFFu) ? OP_BAD : OP_ENDLOOP;
    default: return OP_BAD;
  }
}

static void walker_reset(model_t *m) {
  m->w_addr = 0;
  m->w_depth = 0;
  m->w_prev_cmpw = 0;
}

/* The next word in program order with the error riding on it, then the
 * next fetch address with loop redirects resolved (section 6). */
static void walker_fetch(model_t *m, instr_t *in) {
  int a = m->w_addr;
  uint32_t w;
  int op, next;
  in->pc = a;
  in->op = OP_NONE;
  in->field = 0;
  in->err = ERR_NONE;
  if (a >= PROG_DEPTH) {
    in->err = ERR_PC_OVERFLOW;
    return;
  }
  if (!((m->written >> a) & 1u)) {
    in->err = ERR_UNWRITTEN;
    return;
  }
  w = m->mem[a];
  op = decode_op(w);
  if (op == OP_BAD) {
    in->err = ERR_ILLEGAL;
    return;
  }
  in->op = op;
  in->field = w & 0xFFFFFu;
  if (op == OP_ENDLOOP || (op == OP_CMPW_HI) != (m->w_prev_cmpw != 0)) {
    in->err = ERR_STRUCT;
    return;
  }
  next = a + 1;
  if (op == OP_LOOP) {
    int k = (int)((w >> 16) & 0x3Fu);
    uint32_t n = w & 0xFFFFu;
    int e = a + k;
    if (e > PROG_DEPTH - 1 || !((m->endloop >> e) & 1u) ||
        (m->w_depth > 0 && e >= m->w_end[m->w_depth - 1])) {
      in->err = ERR_STRUCT;
      return;
    }
    if (m->w_depth >= 2) {
      in->err = ERR_LOOP_DEPTH;
      return;
    }
    if (n >= 1u && k >= 2) {
      m->w_start[m->w_depth] = a + 1;
      m->w_end[m->w_depth] = e;
      m->w_count[m->w_depth] = n;
      m->w_depth++;
    } else {
      next = e + 1;
    }
  }
  while (m->w_depth > 0 && next == m->w_end[m->w_depth - 1]) {
    int d = m->w_depth - 1;
    if (m->w_count[d] > 1u) {
      m->w_count[d]--;
      next = m->w_start[d];
      break;
    }
    m->w_depth--;
    next = m->w_end[d] + 1;
  }
  m->w_addr = next;
  m->w_prev_cmpw = (op == OP_CMPW);
}

/* ------------------------------------------------ status bytes and pins */

static uint32_t summary_byte(const model_t *m) {
  uint32_t level = m->wr_ptr - m->cm_ptr;
  uint32_t s = (uint32_t)m->state << 5;
  if (level) s |= 1u << 4;
  if (m->run_flags & FLAG_FAIL) s |= 1u << 3;
  if (m->overflow) s |= 1u << 2;
  if (m->run_flags & (FLAG_LATE | FLAG_TRIG_TIMEOUT)) s |= 1u << 1;
  if (m->host_flags) s |= 1u;
  return s;
}

static uint32_t flag_byte(const model_t *m) {
  return m->run_flags | (m->overflow ? (uint32_t)FLAG_OVERFLOW : 0u) | m->host_flags;
}

static uint32_t sat_add(uint32_t v, uint32_t n) {
  v += n;
  return v > COUNT_MAX ? COUNT_MAX : v;
}

static int compute_pins(const model_t *m) {
  uint32_t p = m->oeb | (m->hk_sel << ELVER_PIN_HK_SEL_LSB);
  int dac_active = m->x_op == OP_DACW && m->x_t < g_par.dac_sync_rise;
  if (m->x_op == OP_SAMPLE && m->x_t < g_par.conv_cycles / 2) p |= 1u << ELVER_PIN_SMPCLK;
  if (dac_active) {
    uint32_t q = m->x_t / g_par.dac_half;
    uint32_t bit = q ? (q - 1u) >> 1 : 0u;
    if ((m->x_field >> (g_par.dac_frame_len - 1u - bit)) & 1u) p |= 1u << ELVER_PIN_DAC_SDO;
    if (q & 1u) p |= 1u << ELVER_PIN_DAC_SCK;
  } else {
    p |= 1u << ELVER_PIN_DAC_SYNC_N;
  }
  if (m->cal_en) p |= 1u << ELVER_PIN_DAC_CAL_EN;
  if (m->in_frame) {
    p |= 1u << ELVER_PIN_MISO_OE;
    if (m->miso) p |= 1u << ELVER_PIN_MISO;
  }
  if (m->state == ST_RUNNING) p |= 1u << ELVER_PIN_RUNNING;
  if (m->state == ST_ERROR) p |= 1u << ELVER_PIN_ERROR;
  if (m->run_flags & FLAG_FAIL) p |= 1u << ELVER_PIN_FAIL;
  if (m->wr_ptr != m->cm_ptr) p |= 1u << ELVER_PIN_CAP_AVAIL;
  return (int)p;
}

static void compute_push(model_t *m) {
  m->push_valid = 0;
  m->push_pair = 0;
  if (m->ts_fine_after_abort) {
    m->push_valid = 1;
    m->push_pair = 2;
    m->push_tag = TAG_TS_FINE;
    m->push_payload = (m->ts_fine << 16) | m->ts_presc;
  } else if (m->x_op == OP_SAMPLE) {
    if (m->x_t == g_par.conv_cycles && !(m->x_field & 1u)) {
      m->push_valid = 1;
      m->push_tag = m->x_src;
      m->push_payload = (m->x_fine << 16) | m->capture;
    }
  } else if (m->x_op == OP_TSTAMP) {
    m->push_valid = 1;
    if (m->x_t == 0) {
      m->push_pair = 1;
      m->push_tag = TAG_TS_COARSE;
      m->push_payload = m->ts_coarse;
    } else {
      m->push_pair = 2;
      m->push_tag = TAG_TS_FINE;
      m->push_payload = (m->ts_fine << 16) | m->ts_presc;
    }
  }
}

/* ------------------------------------------------ host command layer */

/* Byte index within the frame of the byte loaded at the next tx_load. Between
 * frames the byte count is 0, and bytes 0 and 1 both carry the summary, so
 * the same rule serves the load at frame start. */
static int tx_index(const model_t *m) { return m->byte_cnt + 1; }

/* tx_byte of the command port: combinational from the registers (section 12,
 * "Frame layout" and "Streaming"). */
static uint8_t host_tx_byte(const model_t *m) {
  int idx = tx_index(m);
  if (idx < 2) return (uint8_t)summary_byte(m);
  switch (m->cmd) {
    case CMD_READ_ID: {
      static const uint8_t id[4] = {0x45, 0x53, 0x01, 0x00};
      return idx <= 5 ? id[idx - 2] : 0u;
    }
    case CMD_READ_WORD:
      return (idx >= 3 && idx <= 5) ? m->resp[idx - 3] : 0u;
    case CMD_READ_STATUS:
      return idx <= 11 ? m->resp[idx - 2] : 0u;
    case CMD_READ_TIME:
      return idx <= 7 ? m->resp[idx - 2] : 0u;
    case CMD_STREAM:
      if (m->stream_pos == 0) {
        /* first byte of a record: the head, if there is one, else zero */
        if (m->rd_ptr == m->wr_ptr_vis) return 0u;
        return (uint8_t)(m->rec[m->rd_ptr & (CAP_DEPTH - 1)] >> 32);
      }
      return (uint8_t)(m->stream_rec >> (8 * (4 - m->stream_pos)));
    default:
      return 0u;
  }
}

/* The host controller and everything behind it for one edge: the command
 * port's signals of the cycle before the edge, trig and adc_data sampled on
 * the edge. */
static void host_edge(model_t *m, const cmd_port_t *cp, int trig, int adc_data) {
  int running, trig_rise;
  int run_req = 0, abort_req = 0, clr_flags = 0, clr_fifo = 0, time_load = 0;
  uint32_t load_coarse = 0, load_fine = 0;
  uint8_t host_set = 0;
  int take = 0, commit = 0, rewind = 0;
  uint64_t head;
  int head_valid;
  uint32_t level;
  uint32_t new_presc, new_fine, new_coarse;
  int ends = 0, late_ev = 0, tto_ev = 0, fail_ev = 0, do_issue, abort_eff, stop_eff;
  int mem_test = g_hooks.mem_test != 0, port_load = 0;
  instr_t nx;

  /* ---------------- cycle before the edge */
  running = m->state == ST_RUNNING;
  trig_rise = m->trig_sync && !m->trig_prev;
  level = m->wr_ptr - m->cm_ptr;
  head_valid = m->rd_ptr != m->wr_ptr_vis;
  head = m->rec[m->rd_ptr & (CAP_DEPTH - 1)];

  /* ---------------- host: the byte taken by the front end */
  if (cp->tx_load && tx_index(m) >= 2 && m->cmd == CMD_STREAM) {
    if (m->stream_pos == 0) {
      if (m->stream_taken) commit = 1;
      if (head_valid) {
        take = 1;
        m->stream_rec = head;
      } else {
        m->stream_rec = 0;
      }
      m->stream_taken = (uint8_t)take;
    }
    m->stream_pos = (uint8_t)(m->stream_pos == 4 ? 0 : m->stream_pos + 1);
  }

  /* ---------------- host: byte cycle */
  if (cp->rx_valid) {
    int n = m->byte_cnt;
    uint8_t b = cp->rx_byte;
    if (m->byte_cnt < 255) m->byte_cnt++;
    if (n == 0) {
      m->cmd = b;
      switch (b) {
        case CMD_NOP:
        case CMD_READ_ID:
          break;
        case CMD_WRITE_WORD:
        case CMD_READ_WORD:
        case CMD_LOAD_TIME:
          m->pending = 1;
          break;
        case CMD_READ_STATUS: {
          uint32_t ffb = m->first_fail_valid ? (0x80u | (uint32_t)m->first_fail_pc) : 0u;
          m->resp[0] = (uint8_t)m->state;
          m->resp[1] = (uint8_t)m->err_code;
          m->resp[2] = (uint8_t)m->err_pc;
          m->resp[3] = (uint8_t)flag_byte(m);
          m->resp[4] = (uint8_t)level;
          m->resp[5] = (uint8_t)(m->dropped >> 8);
          m->resp[6] = (uint8_t)m->dropped;
          m->resp[7] = (uint8_t)(m->fail_count >> 8);
          m->resp[8] = (uint8_t)m->fail_count;
          m->resp[9] = (uint8_t)ffb;
          break;
        }
        case CMD_READ_TIME:
          m->resp[0] = (uint8_t)(m->coarse >> 24);
          m->resp[1] = (uint8_t)(m->coarse >> 16);
          m->resp[2] = (uint8_t)(m->coarse >> 8);
          m->resp[3] = (uint8_t)m->coarse;
          m->resp[4] = (uint8_t)(m->fine >> 8);
          m->resp[5] = (uint8_t)m->fine;
          break;
        case CMD_RUN:
          /* refused while running, in the cycle after a stop edge, during
           * memory test and in the two cycles after it (sections 7, 17) */
          if (!running && !m->stop_recent && !mem_test && !m->mtest_last && !m->mtest_last2)
            run_req = 1;
          else
            host_set |= FLAG_BUSY;
          break;
        case CMD_ABORT:
          abort_req = 1;
          break;
        case CMD_STREAM:
          m->stream_pos = 0;
          m->stream_taken = 0;
          break;
        case CMD_CLEAR_FLAGS:
          clr_flags = 1;
          break;
        case CMD_CLEAR_FIFO:
          clr_fifo = 1;
          break;
        default:
          host_set |= FLAG_BAD_CMD;
          break;
      }
    } else if (m->pending) {
      switch (m->cmd) {
        case CMD_READ_WORD:
          m->pending = 0;
          m->resp[0] = m->resp[1] = m->resp[2] = 0;
          if (running || mem_test) {
            host_set |= FLAG_BUSY;
          } else if (b >= PROG_DEPTH) {
            host_set |= FLAG_BAD_CMD;
          } else if ((m->written >> b) & 1u) {
            uint32_t w = m->mem[b];
            m->resp[0] = (uint8_t)(w >> 16);
            m->resp[1] = (uint8_t)(w >> 8);
            m->resp[2] = (uint8_t)w;
          }
          break;
        case CMD_WRITE_WORD:
          if (n < 4) {
            m->payload[n - 1] = b;
          } else {
            uint32_t addr = m->payload[0];
            uint32_t w = ((uint32_t)m->payload[1] << 16) | ((uint32_t)m->payload[2] << 8) | b;
            m->pending = 0;
            if (running || mem_test) {
              host_set |= FLAG_BUSY;
            } else if (addr >= PROG_DEPTH) {
              host_set |= FLAG_BAD_CMD;
            } else {
              m->mem[addr] = w;
              m->written |= 1ull << addr;
              if (decode_op(w) == OP_ENDLOOP)
                m->endloop |= 1ull << addr;
              else
                m->endloop &= ~(1ull << addr);
            }
          }
          break;
        case CMD_LOAD_TIME:
          if (n < 6) {
            m->payload[n - 1] = b;
          } else {
            m->pending = 0;
            time_load = 1;
            load_coarse = ((uint32_t)m->payload[0] << 24) | ((uint32_t)m->payload[1] << 16) |
                          ((uint32_t)m->payload[2] << 8) | m->payload[3];
            load_fine = ((uint32_t)m->payload[4] << 8) | b;
          }
          break;
        default:
          break;
      }
    }
  }


  /* ---------------- host: frame end, frame start, refused */
  if (cp->frame_end || cp->frame_error) {
    if (cp->frame_error || m->pending) host_set |= FLAG_FRAMING;
    if (m->stream_taken) rewind = 1;
  }
  if (cp->frame_end || cp->frame_error || cp->frame_start) {
    m->byte_cnt = 0;
    m->cmd = CMD_NOP;
    m->pending = 0;
    m->stream_pos = 0;
    m->stream_taken = 0;
  }
  if (cp->refused) host_set |= FLAG_COLLISION;
  if (clr_flags) m->host_flags = 0;
  m->host_flags |= host_set;

  /* ---------------- time base (new values; exec compares the old ones).
   * Priority on one edge: host LOAD_TIME, the time-load port, the tick. */
  m->host_load_last = (uint8_t)time_load;
  port_load = !time_load && g_hooks.tload;
  if (time_load) {
    new_presc = 0;
    new_fine = load_fine;
    new_coarse = load_coarse;
  } else if (port_load) {
    new_presc = 0;
    new_fine = g_hooks.tload_fine & 0xFFFFu;
    new_coarse = g_hooks.tload_coarse;
  } else if (m->presc == g_par.fine_div - 1u) {
    new_presc = 0;
    new_fine = (m->fine + 1u) & 0xFFFFu;
    new_coarse = new_fine == 0 ? m->coarse + 1u : m->coarse;
  } else {
    new_presc = m->presc + 1u;
    new_fine = m->fine;
    new_coarse = m->coarse;
  }

  /* ---------------- exec: decisions of the cycle */
  if (running && m->x_op != OP_NONE) {
    switch (m->x_op) {
      case OP_WAIT:
        ends = m->x_t == m->x_field;
        break;
      case OP_WAIT_TRIG:
        if (trig_rise) {
          ends = 1;
        } else if (m->x_field != 0 && m->x_t == m->x_field - 1u) {
          ends = 1;
          tto_ev = 1;
        }
        break;
      case OP_WAIT_TIME: {
        uint32_t d = (m->fine - m->x_field) & 0xFFFFu;
        if (d < 0x8000u) {
          ends = 1;
          /* past at issue, or jumped past by a time-load port load applied
           * on the last edge (section 17); a host load jumps without LATE */
          if ((m->x_t == 0 || m->tload_port_last) && d != 0) late_ev = 1;
        }
        break;
      }
      case OP_SAMPLE:
        ends = m->x_t == g_par.conv_cycles;
        break;
      case OP_DACW:
        ends = m->x_t == g_par.dac_cycles - 1u;
        break;
      case OP_TSTAMP:
        ends = m->x_t == 1;
        break;
      case OP_CMPW_HI: {
        uint32_t hi = m->x_field & SAMPLE_MASK;
        fail_ev = m->last_sample < m->cmp_lo || m->last_sample > hi;
        ends = 1;
        break;
      }
      default:
        ends = 1;
        break;
    }
  }
  abort_eff = abort_req && running;
  /* the external stop request acts as ABORT; an ABORT of the same cycle wins */
  stop_eff = (abort_req || g_hooks.ext_stop) && running;
  do_issue = run_req || (ends && !stop_eff);
  nx.op = OP_NONE;
  nx.field = 0;
  nx.pc = 0;
  nx.err = ERR_NONE;
  if (do_issue) {
    uint32_t src_now = run_req ? SRC_NONE : m->cur_src;
    if (run_req) walker_reset(m);
    walker_fetch(m, &nx);
    if (nx.err == ERR_NONE && nx.op == OP_SAMPLE && src_now == SRC_NONE) nx.err = ERR_NO_SOURCE;
  }

  /* run-scoped flags and counters: clear first, then the events */
  if (run_req || clr_flags) {
    m->run_flags = 0;
    m->fail_count = 0;
    m->first_fail_valid = 0;
    m->first_fail_pc = 0;
  }
  if (late_ev) m->run_flags |= FLAG_LATE;
  if (tto_ev) m->run_flags |= FLAG_TRIG_TIMEOUT;
  if (fail_ev) {
    m->run_flags |= FLAG_FAIL;
    m->fail_count = sat_add(m->fail_count, 1);
    if (!m->first_fail_valid) {
      m->first_fail_valid = 1;
      m->first_fail_pc = m->cmp_pc;
    }
  }
  if (running && m->x_op == OP_SAMPLE && m->x_t == g_par.conv_cycles) m->last_sample = m->capture;
  if (run_req) {
    m->err_code = ERR_NONE;
    m->err_pc = 0;
    m->last_sample = 0;
    m->cur_src = SRC_NONE;
  }

  /* ---------------- exec and peripheral flops on the edge */
  m->ts_fine_after_abort = 0;
  m->stop_recent = 0;
  if (stop_eff || (do_issue && (nx.err != ERR_NONE || nx.op == OP_HALT))) {
    if (stop_eff) {
      m->state = abort_eff ? ST_ABORTED : ST_STOPPED;
      /* the fine half of a TSTAMP pair whose coarse record went out */
      m->ts_fine_after_abort = (uint8_t)(m->x_op == OP_TSTAMP && m->x_t == 0);
    } else if (nx.err != ERR_NONE) {
      m->state = ST_ERROR;
      m->err_code = nx.err;
      m->err_pc = nx.pc;
    } else {
      m->state = ST_DONE;
    }
    m->stop_recent = 1;
    m->x_op = OP_NONE;
    m->x_t = 0;
    m->oeb = OEB_ALL_HIGH;
    m->oe_pend = SRC_NONE;
    m->cur_src = SRC_NONE;
    m->cal_en = 0;
  } else if (running || do_issue) {
    if (m->x_op == OP_SAMPLE && m->x_t == g_par.conv_cycles - 1u) m->capture = (uint32_t)adc_data & SAMPLE_MASK;
    /* break-before-make: the enable of the last SEL falls one edge late */
    if (m->oe_pend != SRC_NONE) {
      m->oeb &= ~(1u << (m->oe_pend >= 8u ? 8u : m->oe_pend));
      m->oe_pend = SRC_NONE;
    }
    if (do_issue) {
      m->state = ST_RUNNING;
      m->x_op = nx.op;
      m->x_t = 0;
      m->x_field = nx.field;
      m->x_pc = nx.pc;
      switch (nx.op) {
        case OP_SEL: {
          uint32_t src = nx.field & 0xFu;
          if (src != m->cur_src) {
            m->oeb = OEB_ALL_HIGH;
            if (src >= 8u && src <= 11u) m->hk_sel = src - 8u;
            m->oe_pend = src;
            m->cur_src = src;
          }
          break;
        }
        case OP_SAMPLE:
          m->x_src = m->cur_src;
          m->x_fine = new_fine;
          break;
        case OP_CAL_ON:
          m->cal_en = 1;
          break;
        case OP_CAL_OFF:
          m->cal_en = 0;
          break;
        case OP_TSTAMP:
          m->ts_coarse = new_coarse;
          m->ts_fine = new_fine;
          m->ts_presc = new_presc;
          break;
        case OP_CMPW:
          m->cmp_lo = nx.field & SAMPLE_MASK;
          m->cmp_pc = nx.pc;
          break;
        default:
          break;
      }
    } else if (m->x_t < 0x7FFFFFFFu) {
      m->x_t++;
    }
  }

  /* ---------------- capture FIFO on the edge. Memory test holds it empty as
   * a CLEAR_FIFO in every cycle (section 17). A clear removes the streamer's
   * taken record with the rest: no commit or rewind of it later, and a take
   * of this cycle holds nothing, though its latched record still goes out
   * (section 12, "Streaming"). */
  if (mem_test) clr_fifo = 1;
  if (clr_fifo) m->stream_taken = 0;
  if (clr_flags) {
    m->overflow = 0;
    m->dropped = 0;
  }
  {
    int accept = 0;
    uint32_t wr_old = m->wr_ptr;
    if (m->push_valid) {
      uint32_t room = level - (uint32_t)commit;
      if (clr_fifo) {
        if (m->push_pair == 1) m->pair_fate = PAIR_DISCARD;
      } else if (m->push_pair == 2) {
        accept = m->pair_fate == PAIR_ACCEPT;
      } else if (m->push_pair == 1) {
        accept = room <= CAP_DEPTH - 2;
        m->pair_fate = (uint8_t)(accept ? PAIR_ACCEPT : PAIR_DROP);
        if (!accept) m->dropped = sat_add(m->dropped, 2);
      } else {
        accept = room < CAP_DEPTH;
        if (!accept) m->dropped = sat_add(m->dropped, 1);
      }
      if (!clr_fifo && !accept && m->push_pair != 2) {
        m->overflow = 1;
        m->drop_pending = 1;
      }
    }
    if (clr_fifo) {
      m->wr_ptr = m->rd_ptr = m->cm_ptr = m->wr_ptr_vis = 0;
      m->drop_pending = 0;
    } else {
      if (commit) m->cm_ptr++;
      if (take) m->rd_ptr++;
      if (rewind) m->rd_ptr = m->cm_ptr;
      if (accept) {
        uint64_t r = ((uint64_t)(m->push_tag & 0xFu) << 36) | REC_VALID | m->push_payload;
        if (m->push_pair != 2) {
          if (m->drop_pending) r |= REC_DROPPED;
          m->drop_pending = 0;
        }
        m->rec[m->wr_ptr & (CAP_DEPTH - 1)] = r;
        m->wr_ptr++;
      }
      m->wr_ptr_vis = wr_old;
    }
  }

  /* ---------------- memory test: every word unwritten (section 17) */
  if (mem_test) {
    m->written = 0;
    m->endloop = 0;
  }
  m->mtest_last2 = m->mtest_last;
  m->mtest_last = (uint8_t)mem_test;
  m->tload_port_last = (uint8_t)port_load;

  /* ---------------- time base on the edge */
  m->presc = new_presc;
  m->fine = new_fine;
  m->coarse = new_coarse;


  /* ---------------- trigger synchronizer on the edge */
  m->trig_prev = m->trig_sync;
  m->trig_sync = m->trig_meta;
  m->trig_meta = (uint8_t)(trig & 1);
}

/* ------------------------------------------------------- SPI layer */

/* The command port as the SPI bit engine drives it in the cycle before the
 * edge (section 12, "SPI"): events of the synchronized pins, the byte cycle
 * one cycle after the eighth detected SCK rise. A lone front end never
 * refuses. */
static void spi_cycle(const model_t *m, cmd_port_t *cp) {
  int sck_rise = m->sck_sync && !m->sck_prev;
  int cs_fall = !m->cs_sync && m->cs_prev;
  int cs_rise = m->cs_sync && !m->cs_prev;
  int shift = sck_rise && !m->cs_sync && !cs_fall;
  cp->frame_start = cs_fall;
  cp->tx_load = cs_fall || (shift && m->bit_cnt == 7);
  cp->rx_valid = m->rx_valid;
  cp->rx_byte = m->rx_byte;
  cp->frame_end = cs_rise && m->bit_cnt == 0;
  cp->frame_error = cs_rise && m->bit_cnt != 0;
  cp->refused = 0;
}

static void spi_edge(model_t *m, const cmd_port_t *cp, uint8_t tx_byte, int spi_sck,
                     int spi_cs_n, int spi_mosi) {
  int sck_rise = m->sck_sync && !m->sck_prev;
  int shift = sck_rise && !m->cs_sync && !cp->frame_start;
  int eighth = shift && m->bit_cnt == 7;
  if (cp->frame_end || cp->frame_error) {
    m->in_frame = 0;
    m->bit_cnt = 0;
    m->miso = 0;
  } else if (cp->frame_start) {
    m->in_frame = 1;
    m->bit_cnt = 0;
    m->tx_cur = tx_byte;
    m->miso = (uint8_t)(tx_byte >> 7);
  } else if (shift) {
    m->rx_shift = (uint8_t)((m->rx_shift << 1) | m->mosi_sync);
    if (eighth) {
      m->bit_cnt = 0;
      m->rx_byte = m->rx_shift;
      m->tx_cur = tx_byte;
      m->miso = (uint8_t)(tx_byte >> 7);
    } else {
      m->bit_cnt++;
      m->miso = (uint8_t)((m->tx_cur >> (7 - m->bit_cnt)) & 1u);
    }
  }
  m->rx_valid = (uint8_t)eighth;

  m->sck_prev = m->sck_sync;
  m->cs_prev = m->cs_sync;
  m->sck_sync = m->sck_meta;
  m->cs_sync = m->cs_meta;
  m->mosi_sync = m->mosi_meta;
  m->sck_meta = (uint8_t)(spi_sck & 1);
  m->cs_meta = (uint8_t)(spi_cs_n & 1);
  m->mosi_meta = (uint8_t)(spi_mosi & 1);
}

/* ------------------------------------------------------------ API */

static void check_param(const char *name, int value, int lo, int hi, int even) {
  if (value < lo || value > hi || (even && (value & 1))) {
    fprintf(stderr, "elver_model_init: %s = %d is outside the specification's range %d .. %d%s\n",
            name, value, lo, hi, even ? ", even" : "");
    abort();
  }
}

void elver_model_init(int conv_cycles, int dac_frame_len, int dac_div, int fine_div) {
  check_param("CONV_CYCLES", conv_cycles, 4, 64, 1);
  check_param("DAC_FRAME_LEN", dac_frame_len, 8, 20, 0);
  check_param("DAC_DIV", dac_div, 2, 16, 1);
  check_param("FINE_DIV", fine_div, 2, 1024, 0);
  g_par.conv_cycles = (uint32_t)conv_cycles;
  g_par.dac_frame_len = (uint32_t)dac_frame_len;
  g_par.dac_div = (uint32_t)dac_div;
  g_par.fine_div = (uint32_t)fine_div;
  g_par.dac_half = g_par.dac_div / 2u;
  g_par.dac_cycles = (g_par.dac_frame_len + 2u) * g_par.dac_div;
  g_par.dac_sync_rise = (2u * g_par.dac_frame_len + 1u) * g_par.dac_half;
  memset(&g_model, 0, sizeof g_model);
  memset(&g_hooks, 0, sizeof g_hooks);
  reset_state(&g_model);
  g_model.pins = compute_pins(&g_model);
}

static void require_init(void) {
  if (g_par.dac_div == 0) {
    fprintf(stderr, "elver_model: stepped before elver_model_init\n");
    abort();
  }
}

int elver_model_step(int rst_n, int spi_sck, int spi_cs_n, int spi_mosi,
                     int trig, int adc_data) {
  model_t *m = &g_model;
  cmd_port_t cp;
  uint8_t tx_byte;
  require_init();
  if (!rst_n) {
    reset_state(m);
    m->pins = compute_pins(m);
    return m->pins;
  }
  spi_cycle(m, &cp);
  tx_byte = host_tx_byte(m);
  host_edge(m, &cp, trig, adc_data);
  spi_edge(m, &cp, tx_byte, spi_sck, spi_cs_n, spi_mosi);
  compute_push(m);
  m->pins = compute_pins(m);
  return m->pins;
}

int elver_model_step_cmd(int rst_n, int frame_start, int tx_load, int rx_valid, int rx_byte,
                         int frame_end, int frame_error, int refused, int trig, int adc_data) {
  model_t *m = &g_model;
  cmd_port_t cp;
  const int spi_pins = (1 << ELVER_PIN_MISO) | (1 << ELVER_PIN_MISO_OE);
  require_init();
  if (!rst_n) {
    reset_state(m);
  } else {
    cp.frame_start = frame_start & 1;
    cp.tx_load = tx_load & 1;
    cp.rx_valid = rx_valid & 1;
    cp.rx_byte = (uint8_t)rx_byte;
    cp.frame_end = frame_end & 1;
    cp.frame_error = frame_error & 1;
    cp.refused = refused & 1;
    host_edge(m, &cp, trig, adc_data);
    compute_push(m);
  }
  m->pins = compute_pins(m) & ~spi_pins;
  return m->pins;
}

int elver_model_tx_byte(void) { return host_tx_byte(&g_model); }

void elver_model_set_hooks(int ext_stop, int tload, int tload_coarse, int tload_fine,
                           int mem_test) {
  g_hooks.ext_stop = ext_stop & 1;
  g_hooks.tload = tload & 1;
  g_hooks.tload_coarse = (uint32_t)tload_coarse;
  g_hooks.tload_fine = (uint32_t)tload_fine & 0xFFFFu;
  g_hooks.mem_test = mem_test & 1;
}

int elver_model_push(int *tag, int *payload, int *pair) {
  const model_t *m = &g_model;
  if (!m->push_valid) return 0;
  if (tag) *tag = (int)m->push_tag;
  if (payload) *payload = (int)m->push_payload;
  if (pair) *pair = m->push_pair;
  return 1;
}

int elver_model_state(void) { return g_model.state; }
int elver_model_err_code(void) { return g_model.err_code; }
int elver_model_err_pc(void) { return g_model.err_pc; }
int elver_model_fifo_level(void) { return (int)(g_model.wr_ptr - g_model.cm_ptr); }
int elver_model_flags(void) { return (int)flag_byte(&g_model); }
int elver_model_coarse(void) { return (int)g_model.coarse; }
int elver_model_fine(void) { return (int)g_model.fine; }
int elver_model_presc(void) { return (int)g_model.presc; }
int elver_model_host_load(void) { return g_model.host_load_last; }
