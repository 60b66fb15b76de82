// Reference of the March memory BIST, written from the memory BIST page:
// the March C- elements, the data backgrounds, the operation of every cycle
// of a test (section 6) and the register and result encodings (sections 4
// and 8).
package tb_mbist_ref_pkg;
  import tb_mbist_fault_pkg::*;

  localparam int unsigned WORDS = 64;
  localparam int unsigned AW = 6;
  localparam int unsigned PROG_W = 32;
  localparam int unsigned CAP_W = 44;
  localparam int unsigned OPS_PER_BG = 10 * WORDS;
  localparam int unsigned BG_COUNT = 3;
  localparam int unsigned ELEM_COUNT = 6;
  localparam int unsigned COUNT_MAX = 16'hffff;
  localparam int unsigned RESULT_COUNT_MAX = 15;

  // Registers, section 4.
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_CFG = 12'h004;
  localparam logic [11:0] REG_PAUSE = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_FAIL_COUNT = 12'h010;
  localparam logic [11:0] REG_FIRST_FAIL = 12'h014;
  localparam logic [11:0] REG_FAIL_BITS_LO = 12'h018;
  localparam logic [11:0] REG_FAIL_BITS_HI = 12'h01C;
  localparam logic [11:0] REG_IRQ_EN = 12'h020;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h024;
  localparam logic [11:0] REG_RESULT = 12'h028;
  localparam logic [31:0] CTRL_START = 32'h1;
  localparam logic [31:0] CTRL_REFUSED_CLR = 32'h2;
  localparam logic [31:0] CFG_RESET = 32'h73;
  localparam logic [1:0] MEM_PROG = 2'b01;
  localparam logic [1:0] MEM_CAP = 2'b10;
  localparam logic [2:0] BG_ALL = 3'b111;

  typedef enum int {
    OP_W0   = 0,
    OP_W1   = 1,
    OP_R0   = 2,
    OP_R1   = 3,
    OP_NONE = 4
  } op_e;

  localparam int unsigned BG_SOLID = 0;
  localparam int unsigned BG_CHECKER = 1;
  localparam int unsigned BG_STRIPE = 2;

  // One cycle of a test: the background, element, operation and address.
  typedef struct {
    int unsigned bg;
    int unsigned elem;
    op_e         op;
    int unsigned addr;
  } step_t;

  // Background word D(a) at a width (section 5).
  function automatic word_t background(int unsigned bg, int unsigned addr, int unsigned width);
    word_t value;
    value = '0;
    for (int unsigned b = 0; b < width; b++) begin
      case (bg)
        BG_CHECKER: value[b] = addr[0] ^ b[0];
        BG_STRIPE: value[b] = b[0];
        default: value[b] = 1'b0;
      endcase
    end
    return value;
  endfunction

  function automatic word_t width_mask(int unsigned width);
    return (width >= MAX_WIDTH) ? '1 : ((word_t'(1) << width) - word_t'(1));
  endfunction

  function automatic int unsigned bg_count(logic [2:0] bg_sel);
    return int'(bg_sel[0]) + int'(bg_sel[1]) + int'(bg_sel[2]);
  endfunction

  // Selected backgrounds in the order solid, checkerboard, column stripe.
  function automatic int unsigned bg_of(logic [2:0] bg_sel, int unsigned index);
    int unsigned seen;
    seen = 0;
    for (int unsigned code = 0; code < BG_COUNT; code++) begin
      if (bg_sel[code]) begin
        if (seen == index) return code;
        seen++;
      end
    end
    return BG_SOLID;
  endfunction

  // Operations of one complete test, R = 640 + 2P per background.
  function automatic int unsigned test_length(logic [2:0] bg_sel, int unsigned pause);
    return bg_count(bg_sel) * (OPS_PER_BG + 2 * pause);
  endfunction

  // The operation in cycle s+1+t of a test (section 6, cycle table).
  function automatic step_t step_at(logic [2:0] bg_sel, int unsigned pause, int unsigned t);
    step_t step;
    int unsigned per_bg;
    int unsigned u;
    int unsigned i;
    int unsigned k;
    per_bg = OPS_PER_BG + 2 * pause;
    step.bg = bg_of(bg_sel, t / per_bg);
    u = t % per_bg;
    step.op = OP_NONE;
    step.addr = 0;
    step.elem = 0;
    if (u < WORDS) begin
      step.elem = 0;
      step.op   = OP_W0;
      step.addr = u;
      return step;
    end
    u -= WORDS;
    if (u < pause) return step;
    u -= pause;
    if (u < 2 * WORDS) begin
      i = u / 2;
      k = u % 2;
      step.elem = 1;
      step.op = k == 0 ? OP_R0 : OP_W1;
      step.addr = i;
      return step;
    end
    u -= 2 * WORDS;
    if (u < pause) return step;
    u -= pause;
    if (u < 6 * WORDS) begin
      step.elem = 2 + u / (2 * WORDS);
      i = (u % (2 * WORDS)) / 2;
      k = u % 2;
      case (step.elem)
        2: step.op = k == 0 ? OP_R1 : OP_W0;
        3: step.op = k == 0 ? OP_R0 : OP_W1;
        default: step.op = k == 0 ? OP_R1 : OP_W0;
      endcase
      step.addr = (step.elem >= 3) ? WORDS - 1 - i : i;
      return step;
    end
    u -= 6 * WORDS;
    step.elem = 5;
    step.op   = OP_R0;
    step.addr = u;
    return step;
  endfunction

  // Port values of one memory for an operation (section 6, port table).
  typedef struct {
    logic          we;
    logic [AW-1:0] waddr;
    word_t         wdata;
    logic [AW-1:0] raddr;
  } port_t;

  function automatic port_t port_of(step_t step, int unsigned width);
    port_t port;
    word_t data;
    port.we = 1'b0;
    port.waddr = '0;
    port.wdata = '0;
    port.raddr = '0;
    data = background(step.bg, step.addr, width);
    case (step.op)
      OP_W0, OP_W1: begin
        port.we = 1'b1;
        port.waddr = AW'(step.addr);
        port.wdata = (step.op == OP_W0) ? data : (~data & width_mask(width));
        port.raddr = ~AW'(step.addr);
      end
      OP_R0, OP_R1: port.raddr = AW'(step.addr);
      default: ;
    endcase
    return port;
  endfunction

  // Expected word of a read.
  function automatic word_t expected_of(step_t step, int unsigned width);
    word_t data;
    data = background(step.bg, step.addr, width);
    return (step.op == OP_R0) ? data : (~data & width_mask(width));
  endfunction

  function automatic int unsigned lowest_bit(word_t vector);
    for (int unsigned b = 0; b < MAX_WIDTH; b++) if (vector[b]) return b;
    return 0;
  endfunction

endpackage
