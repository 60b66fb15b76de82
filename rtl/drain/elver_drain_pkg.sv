// AHB burst drain engine: sizes, register map, AMBA codes and the ring
// level arithmetic shared by the register block and the control unit.
package elver_drain_pkg;
  // Burst buffer: eight records of two words, one INCR16 burst.
  localparam int unsigned BUF_RECORDS = 8;
  localparam int unsigned BUF_AW = 3;
  localparam int unsigned FILL_W = 4;
  localparam int unsigned BEAT_W = 4;
  localparam int unsigned BEATS_W = 5;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned ENTRY_W = 2 * WORD_W;

  // Ring: size in 64-byte slots, indices in records with a wrap bit.
  localparam int unsigned SIZE_W = 13;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned LVL_W = 17;
  localparam int unsigned BASE_W = 26;
  localparam int unsigned SLOT_SHIFT = 6;
  localparam int unsigned SEQ_W = 24;
  localparam int unsigned IDLE_W = 16;
  localparam logic [IDLE_W-1:0] IDLE_TIME_RESET = 16'h0100;

  // APB: 4 KB window, word registers at PADDR[11:2].
  localparam int unsigned APB_AW = 12;
  localparam int unsigned REG_AW = 10;
  localparam logic [REG_AW-1:0] REG_CTRL = 10'd0;
  localparam logic [REG_AW-1:0] REG_STATUS = 10'd1;
  localparam logic [REG_AW-1:0] REG_IDLE_TIME = 10'd2;
  localparam logic [REG_AW-1:0] REG_IRQ_EN = 10'd3;
  localparam logic [REG_AW-1:0] REG_IRQ_THRESH = 10'd4;
  localparam logic [REG_AW-1:0] REG_IRQ_STATUS = 10'd5;
  localparam logic [REG_AW-1:0] REG_RING_BASE = 10'd6;
  localparam logic [REG_AW-1:0] REG_RING_SIZE = 10'd7;
  localparam logic [REG_AW-1:0] REG_RING_WR = 10'd8;
  localparam logic [REG_AW-1:0] REG_RING_RD = 10'd9;
  localparam logic [REG_AW-1:0] REG_RING_LEVEL = 10'd10;
  localparam logic [REG_AW-1:0] REG_SEQ = 10'd11;
  localparam logic [REG_AW-1:0] REG_WRITTEN = 10'd12;
  localparam logic [REG_AW-1:0] REG_ERR_ADDR = 10'd13;
  localparam logic [REG_AW-1:0] REG_FIFO_STAT = 10'd14;

  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_OWNER = 1;
  localparam int unsigned CTRL_FLUSH = 2;
  localparam int unsigned CTRL_ERR_CLR = 3;

  // STATUS and FIFO_STAT fields.
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_FULL = 1;
  localparam int unsigned STATUS_ERROR = 2;
  localparam int unsigned STATUS_OWNER = 3;
  localparam int unsigned STATUS_FLUSH_PEND = 4;
  localparam int unsigned FSTAT_LEVEL_LSB = 16;
  localparam int unsigned FSTAT_OVERFLOW = 24;

  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_LEVEL = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_FLUSH_DONE = 2;

  localparam int unsigned RD_WRAP_BIT = 16;

  // AMBA 2 AHB encodings.
  localparam logic [1:0] HTRANS_IDLE = 2'b00;
  localparam logic [1:0] HTRANS_NONSEQ = 2'b10;
  localparam logic [1:0] HTRANS_SEQ = 2'b11;
  localparam logic [2:0] HBURST_SINGLE = 3'b000;
  localparam logic [2:0] HBURST_INCR = 3'b001;
  localparam logic [2:0] HBURST_INCR16 = 3'b111;
  localparam logic [2:0] HSIZE_WORD = 3'b010;
  localparam logic [1:0] HRESP_OKAY = 2'b00;
  localparam logic [1:0] HRESP_ERROR = 2'b01;
  localparam logic [1:0] HRESP_RETRY = 2'b10;
  localparam logic [1:0] HRESP_SPLIT = 2'b11;
  // Data access, privileged, not bufferable, not cacheable.
  localparam logic [3:0] HPROT_DATA_PRIV = 4'b0011;

endpackage
