// Housekeeping limit monitor: sizes, register map and field positions
// (HK monitor page, section 5).
package elver_hkmon_pkg;
  import elver_pkg::*;

  localparam int unsigned HK_INPUTS = 4;
  localparam int unsigned HK_INPUT_W = 2;
  // Two limits per input; limit vectors hold the low limits in [3:0] and the
  // high limits in [7:4].
  localparam int unsigned LIMITS = 2 * HK_INPUTS;
  localparam int unsigned LIMIT_IDX_W = $clog2(LIMITS);
  localparam int unsigned LIMIT_LO = 0;
  localparam int unsigned LIMIT_HI = 1;
  localparam int unsigned VCOUNT_W = 16;
  localparam int unsigned PERSIST_W = 4;
  // Samples and limits widened by two bits, so that a 14-bit signed or
  // unsigned value and its hysteresis sums compare without wrap.
  localparam int unsigned WIDE_W = SAMPLE_W + 2;

  // APB: 4 KB window, word registers at PADDR[11:2].
  localparam int unsigned APB_AW = 12;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned REG_AW = 10;
  localparam logic [REG_AW-1:0] REG_ALARM = 10'h000;
  localparam logic [REG_AW-1:0] REG_ACTIVE = 10'h001;
  localparam logic [REG_AW-1:0] REG_LIM_EN = 10'h002;
  localparam logic [REG_AW-1:0] REG_IRQ_EN = 10'h003;
  localparam logic [REG_AW-1:0] REG_STOP_EN = 10'h004;
  // Per-input block: word address {INPUT_PREFIX, input, register}.
  localparam int unsigned IN_REG_W = 3;
  localparam int unsigned IN_PREFIX_W = REG_AW - HK_INPUT_W - IN_REG_W;
  localparam logic [IN_PREFIX_W-1:0] INPUT_PREFIX = 5'b00010;
  localparam logic [IN_REG_W-1:0] IN_CFG = 3'd0;
  localparam logic [IN_REG_W-1:0] IN_LOW = 3'd1;
  localparam logic [IN_REG_W-1:0] IN_HIGH = 3'd2;
  localparam logic [IN_REG_W-1:0] IN_HYST = 3'd3;
  localparam logic [IN_REG_W-1:0] IN_LAST = 3'd4;
  localparam logic [IN_REG_W-1:0] IN_PEAK = 3'd5;
  localparam logic [IN_REG_W-1:0] IN_VCOUNT = 3'd6;
  localparam logic [IN_REG_W-1:0] IN_CLEAR = 3'd7;

  // Field positions.
  localparam int unsigned CFG_SIGNED = 8;
  localparam int unsigned PEAK_MAX_LSB = 16;
  localparam int unsigned PEAK_VALID = 31;
  localparam int unsigned VCOUNT_HI_LSB = 16;
  localparam int unsigned CLEAR_LO_COUNT = 0;
  localparam int unsigned CLEAR_HI_COUNT = 1;
  localparam int unsigned CLEAR_PEAK = 2;

  localparam logic [SAMPLE_W-1:0] HIGH_RESET = 14'h3FFF;

  // First record tag of the housekeeping inputs (HK0).
  localparam logic [TAG_W-1:0] TAG_HK0 = SRC_HK0;
endpackage
