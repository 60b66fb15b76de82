// March memory BIST: sizes, register map and fields, March C- element and
// operation codes, data background codes, the default configuration.
package elver_mbist_pkg;
  // Both memories are tested in lockstep, so they share one address range.
  localparam int unsigned WORDS = elver_pkg::PROG_DEPTH;
  localparam int unsigned MEM_AW = $clog2(WORDS);
  localparam int unsigned PROG_W = elver_pkg::PROG_PHYS_W;
  localparam int unsigned CAP_W = elver_pkg::CAP_PHYS_W;
  // The fail vector holds the wider memory's word, the capture memory's (44
  // bits against 32; elver_mbist_ctrl stops the elaboration if it is not).
  localparam int unsigned VEC_W = CAP_W;
  localparam int unsigned BIT_IDX_W = $clog2(VEC_W);

  localparam int unsigned MEMS = elver_pkg::MT_MEMS;
  localparam int unsigned MEM_PROG = elver_pkg::MT_MEM_PROG;
  localparam int unsigned MEM_CAP = elver_pkg::MT_MEM_CAP;

  localparam int unsigned PAUSE_W = 24;
  localparam int unsigned FAIL_COUNT_W = 16;
  localparam int unsigned RESULT_W = 32;
  localparam logic [FAIL_COUNT_W-1:0] FAIL_COUNT_MAX = '1;

  // March C- elements M0..M5 (memory BIST page, section 5).
  localparam int unsigned ELEM_W = 3;
  localparam logic [ELEM_W-1:0] ELEM_M0 = 3'd0;
  localparam logic [ELEM_W-1:0] ELEM_M1 = 3'd1;
  localparam logic [ELEM_W-1:0] ELEM_M2 = 3'd2;
  localparam logic [ELEM_W-1:0] ELEM_M3 = 3'd3;
  localparam logic [ELEM_W-1:0] ELEM_M4 = 3'd4;
  localparam logic [ELEM_W-1:0] ELEM_M5 = 3'd5;

  // Operation codes: bit 1 marks a read, bit 0 the inverse of the background.
  localparam int unsigned OP_W = 2;
  localparam logic [OP_W-1:0] MOP_W0 = 2'd0;
  localparam logic [OP_W-1:0] MOP_W1 = 2'd1;
  localparam logic [OP_W-1:0] MOP_R0 = 2'd2;
  localparam logic [OP_W-1:0] MOP_R1 = 2'd3;
  localparam int unsigned MOP_READ_BIT = 1;
  localparam int unsigned MOP_INVERSE_BIT = 0;

  // Data backgrounds, run in code order; CFG.BG holds one bit per code.
  localparam int unsigned BG_W = 2;
  localparam int unsigned BGS = 3;
  localparam logic [BG_W-1:0] BG_SOLID = 2'd0;
  localparam logic [BG_W-1:0] BG_CHECKER = 2'd1;
  localparam logic [BG_W-1:0] BG_COLUMN = 2'd2;

  // Position of one operation in the test.
  typedef struct packed {
    logic [BG_W-1:0]   bg;
    logic [ELEM_W-1:0] elem;
    logic [MEM_AW-1:0] addr;
    logic              second;  // second operation of a two-operation element
  } mbist_pos_t;

  // Default configuration: the CFG and PAUSE reset values and the JTAG start.
  localparam logic [MEMS-1:0] DEFAULT_MEM = '1;
  localparam logic [BGS-1:0] DEFAULT_BG = '1;
  localparam logic DEFAULT_STOP = 1'b0;
  localparam logic [PAUSE_W-1:0] DEFAULT_PAUSE = '0;

  // APB: 4 KB window, word registers at PADDR[11:2].
  localparam int unsigned APB_AW = 12;
  localparam int unsigned REG_AW = 10;
  localparam int unsigned WORD_W = 32;
  localparam logic [REG_AW-1:0] REG_CTRL = 10'd0;
  localparam logic [REG_AW-1:0] REG_CFG = 10'd1;
  localparam logic [REG_AW-1:0] REG_PAUSE = 10'd2;
  localparam logic [REG_AW-1:0] REG_STATUS = 10'd3;
  localparam logic [REG_AW-1:0] REG_FAIL_COUNT = 10'd4;
  localparam logic [REG_AW-1:0] REG_FIRST_FAIL = 10'd5;
  localparam logic [REG_AW-1:0] REG_FAIL_BITS_LO = 10'd6;
  localparam logic [REG_AW-1:0] REG_FAIL_BITS_HI = 10'd7;
  localparam logic [REG_AW-1:0] REG_IRQ_EN = 10'd8;
  localparam logic [REG_AW-1:0] REG_IRQ_STATUS = 10'd9;
  localparam logic [REG_AW-1:0] REG_RESULT = 10'd10;

  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_REFUSED_CLR = 1;

  localparam int unsigned CFG_MEM_LSB = 0;
  localparam int unsigned CFG_BG_LSB = 4;
  localparam int unsigned CFG_STOP = 8;

  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_DONE = 1;
  localparam int unsigned STATUS_REFUSED = 2;
  localparam int unsigned STATUS_STOPPED = 3;
  localparam int unsigned STATUS_PASS_LSB = 4;
  localparam int unsigned STATUS_FAIL_LSB = 6;
  localparam int unsigned STATUS_RUN_MEM_LSB = 8;
  localparam int unsigned STATUS_RUN_BG_LSB = 12;
  localparam int unsigned STATUS_RUN_STOP = 15;
  localparam int unsigned STATUS_RUN_JTAG = 16;

  localparam int unsigned FIRST_ADDR_LSB = 0;
  localparam int unsigned FIRST_ELEM_LSB = 8;
  localparam int unsigned FIRST_OP_LSB = 12;
  localparam int unsigned FIRST_BG_LSB = 16;
  localparam int unsigned FIRST_MEM = 24;
  localparam int unsigned FIRST_VALID = 31;

  localparam int unsigned IRQ_DONE = 0;

  // JTAG result vector (memory BIST page, section 8).
  localparam int unsigned RES_DONE = 0;
  localparam int unsigned RES_BUSY = 1;
  localparam int unsigned RES_REFUSED = 2;
  localparam int unsigned RES_STOPPED = 3;
  localparam int unsigned RES_PASS_LSB = 4;
  localparam int unsigned RES_FAIL_LSB = 6;
  localparam int unsigned RES_MEM = 8;
  localparam int unsigned RES_ADDR_LSB = 9;
  localparam int unsigned RES_ELEM_LSB = 15;
  localparam int unsigned RES_OP_LSB = 18;
  localparam int unsigned RES_BG_LSB = 20;
  localparam int unsigned RES_BIT_LSB = 22;
  localparam int unsigned RES_COUNT_LSB = 28;
  localparam int unsigned RES_COUNT_W = 4;

endpackage
