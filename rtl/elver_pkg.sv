// elver-seq shared definitions: parameters, ISA encoding, error codes,
// run states, record tags, host command codes and status layout.
package elver_pkg;

  // ---------------------------------------------------------------- sizes
  localparam int unsigned PROG_DEPTH = 64;
  localparam int unsigned PROG_AW = 6;
  localparam int unsigned PROG_WIDTH = 24;
  // PC is one bit wider than the address so that "past the last word" (64)
  // can ride with the word as PC_OVERFLOW.
  localparam int unsigned PC_W = 7;
  localparam int unsigned FIELD_W = 20;
  localparam int unsigned WAIT_W = 20;
  localparam int unsigned LOOP_CNT_W = 16;
  localparam int unsigned LOOP_OFS_W = 6;
  localparam int unsigned LOOP_LEVELS = 2;
  localparam int unsigned CONV_CYCLES = 16;
  localparam int unsigned CAP_DEPTH = 64;
  localparam int unsigned DAC_FRAME_LEN = 16;
  localparam int unsigned DAC_FRAME_MAX = 20;
  localparam int unsigned DAC_DIV = 2;
  localparam int unsigned FINE_DIV = 750;
  localparam int unsigned PRESC_W = 10;
  localparam int unsigned FINE_W = 16;
  localparam int unsigned COARSE_W = 32;
  localparam int unsigned SAMPLE_W = 14;
  localparam int unsigned NUM_CH = 8;
  localparam int unsigned SRC_W = 4;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned PAYLOAD_W = 32;
  localparam int unsigned REC_W = 40;
  localparam int unsigned COUNT_W = 16;

  // ------------------------------------------------------- major opcodes
  localparam logic [3:0] MAJ_ILLEGAL0 = 4'h0;
  localparam logic [3:0] MAJ_WAIT = 4'h1;
  localparam logic [3:0] MAJ_WAIT_TRIG = 4'h2;
  localparam logic [3:0] MAJ_WAIT_TIME = 4'h3;
  localparam logic [3:0] MAJ_SEL = 4'h4;
  localparam logic [3:0] MAJ_SAMPLE = 4'h5;
  localparam logic [3:0] MAJ_DACW = 4'h6;
  localparam logic [3:0] MAJ_CMPW = 4'h7;
  localparam logic [3:0] MAJ_CMPW_HI = 4'h8;
  localparam logic [3:0] MAJ_CTRL = 4'h9;
  localparam logic [3:0] MAJ_ENDLOOP = 4'hA;
  localparam logic [3:0] MAJ_ILLEGALB = 4'hB;
  // LOOP owns 0xC..0xF: prefix 2'b11 in [23:22].
  localparam logic [1:0] LOOP_PREFIX = 2'b11;

  // CTRL operations, word bits [2:0]
  localparam logic [2:0] CTRL_HALT = 3'd0;
  localparam logic [2:0] CTRL_TSTAMP = 3'd1;
  localparam logic [2:0] CTRL_CAL_OFF = 3'd2;
  localparam logic [2:0] CTRL_CAL_ON = 3'd3;

  // SEL sources, word bits [3:0]
  localparam logic [SRC_W-1:0] SRC_CH0 = 4'd0;
  localparam logic [SRC_W-1:0] SRC_HK0 = 4'd8;
  localparam logic [SRC_W-1:0] SRC_NONE = 4'hF;

  // ------------------------------------------------ predecoded operations
  typedef enum logic [3:0] {
    OP_WAIT      = 4'd0,
    OP_WAIT_TRIG = 4'd1,
    OP_WAIT_TIME = 4'd2,
    OP_SEL       = 4'd3,
    OP_SAMPLE    = 4'd4,
    OP_DACW      = 4'd5,
    OP_CMPW      = 4'd6,
    OP_CMPW_HI   = 4'd7,
    OP_HALT      = 4'd8,
    OP_TSTAMP    = 4'd9,
    OP_CAL_OFF   = 4'd10,
    OP_CAL_ON    = 4'd11,
    OP_LOOP      = 4'd12,
    OP_BAD       = 4'd15
  } op_e;

  // ----------------------------------------------------------- errors
  typedef enum logic [3:0] {
    ERR_NONE        = 4'h0,
    ERR_ILLEGAL     = 4'h1,
    ERR_LOOP_DEPTH  = 4'h2,
    ERR_STRUCT      = 4'h3,
    ERR_UNWRITTEN   = 4'h4,
    ERR_PC_OVERFLOW = 4'h5,
    ERR_NO_SOURCE   = 4'h6
  } err_e;

  // ------------------------------------------------------- run states
  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_RUNNING = 3'd1,
    ST_DONE    = 3'd2,
    ST_ERROR   = 3'd3,
    ST_ABORTED = 3'd4,
    // Stopped by the core's external stop request (a companion block, or an
    // ABORT that a command-port arbiter refused as a frame).
    ST_STOPPED = 3'd5
  } state_e;

  // Instruction handed from fetch (D stage) to exec. field is the word's
  // low 20 bits: n, timeout, fine target, source, DAC data, bound, or the
  // CAL value. err is the predecode error riding with the word.
  typedef struct packed {
    op_e                op;
    logic [FIELD_W-1:0] field;
    logic [PC_W-1:0]    pc;
    err_e               err;
  } instr_t;

  // ----------------------------------------------------------- records
  localparam logic [TAG_W-1:0] TAG_TS_COARSE = 4'd12;
  localparam logic [TAG_W-1:0] TAG_TS_FINE = 4'd13;
  // Record flag nibble, bits [35:32] of a record.
  localparam int unsigned REC_VALID_BIT = 35;
  localparam int unsigned REC_DROPPED_BIT = 34;

  // ---------------------------------------------------- host commands
  localparam logic [7:0] CMD_NOP = 8'h00;
  localparam logic [7:0] CMD_READ_ID = 8'h01;
  localparam logic [7:0] CMD_WRITE_WORD = 8'h10;
  localparam logic [7:0] CMD_READ_WORD = 8'h11;
  localparam logic [7:0] CMD_READ_STATUS = 8'h20;
  localparam logic [7:0] CMD_READ_TIME = 8'h21;
  localparam logic [7:0] CMD_RUN = 8'h30;
  localparam logic [7:0] CMD_ABORT = 8'h31;
  localparam logic [7:0] CMD_LOAD_TIME = 8'h40;
  localparam logic [7:0] CMD_STREAM = 8'h50;
  localparam logic [7:0] CMD_CLEAR_FLAGS = 8'h60;
  localparam logic [7:0] CMD_CLEAR_FIFO = 8'h61;

  // READ_ID response bytes: "ES", version 1.0
  localparam logic [7:0] ID_BYTE0 = 8'h45;
  localparam logic [7:0] ID_BYTE1 = 8'h53;
  localparam logic [7:0] ID_VER_MAJOR = 8'h01;
  localparam logic [7:0] ID_VER_MINOR = 8'h00;

  localparam int unsigned STATUS_BYTES = 10;

  // Sticky flag bits, status byte 3.
  localparam int unsigned FLAG_FAIL = 0;
  localparam int unsigned FLAG_LATE = 1;
  localparam int unsigned FLAG_TRIG_TIMEOUT = 2;
  localparam int unsigned FLAG_OVERFLOW = 3;
  localparam int unsigned FLAG_FRAMING = 4;
  localparam int unsigned FLAG_BUSY = 5;
  localparam int unsigned FLAG_BAD_CMD = 6;
  // A frame refused by a command-port arbiter (system top only).
  localparam int unsigned FLAG_COLLISION = 7;

  // Status summary byte, sent in frame bytes 0 and 1.
  localparam int unsigned SUM_STATE_LSB = 5;
  localparam int unsigned SUM_CAP_AVAIL = 4;
  localparam int unsigned SUM_FAIL = 3;
  localparam int unsigned SUM_OVERFLOW = 2;
  localparam int unsigned SUM_TIMING = 1;
  localparam int unsigned SUM_HOST_ERR = 0;

  // ------------------------------------------------------ memory test
  // The physical word behind elver_ram_1r1w: a 64-word memory is tiled from
  // the SRAM macros (one 64x22 up to 22 bits, one 64x32 up to 32, two 64x22
  // up to 44), any other depth is a flop array of its own width. The
  // behavioral array has the same width, padding bits included, so that a
  // memory test sees one word shape in simulation and on the chip. The
  // wrapper derives the width from its parameters; the two widths below are
  // the ones it gives the program and capture memories, and a mismatch is a
  // port width error at elaboration.
  localparam int unsigned RAM_MACRO_DEPTH = 64;
  localparam int unsigned RAM_NARROW_W = 22;
  localparam int unsigned RAM_WIDE_W = 32;

  // The two memories the memory test port reaches.
  localparam int unsigned MT_MEMS = 2;
  localparam int unsigned MT_MEM_PROG = 0;
  localparam int unsigned MT_MEM_CAP = 1;
  localparam int unsigned CAP_AW = $clog2(CAP_DEPTH);
  // 24 bits in one 64x32 macro; 40 bits in two 64x22 macros.
  localparam int unsigned PROG_PHYS_W = RAM_WIDE_W;
  localparam int unsigned CAP_PHYS_W = 2 * RAM_NARROW_W;

endpackage
