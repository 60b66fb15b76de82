// External time-sync input: widths, register map, field positions, reset
// values and arming states shared by its units.
package elver_tsync_pkg;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned FILTER_W = 16;
  // One bit wider than the filter length so that a held level saturates
  // above every programmable length and is detected only once.
  localparam int unsigned RUN_W = FILTER_W + 1;
  localparam int unsigned PERIOD_W = 28;
  localparam int unsigned TOL_W = 24;
  localparam int unsigned ELAPSED_W = PERIOD_W + 1;
  localparam int unsigned CNT_W = 16;
  localparam int unsigned DESYNC_W = 16;
  localparam logic [FILTER_W-1:0] FILTER_RESET = 16'd1;
  // One second of the 49.152 MHz clock.
  localparam logic [PERIOD_W-1:0] PERIOD_RESET = 28'd49_152_000;
  localparam logic [TOL_W-1:0] TOL_RESET = 24'd4096;

  typedef enum logic [1:0] {
    TS_DISARMED = 2'd0,
    TS_ARMED    = 2'd1,
    TS_TRACKING = 2'd2
  } ts_state_e;

  localparam logic MODE_ONE_SHOT = 1'b0;
  localparam logic MODE_CONTINUOUS = 1'b1;

  // APB: 4 KB window, word registers at PADDR[11:2].
  localparam int unsigned APB_AW = 12;
  localparam int unsigned REG_AW = 10;
  localparam logic [REG_AW-1:0] REG_CONFIG = 10'd0;
  localparam logic [REG_AW-1:0] REG_CMD = 10'd1;
  localparam logic [REG_AW-1:0] REG_STATUS = 10'd2;
  localparam logic [REG_AW-1:0] REG_FILTER = 10'd3;
  localparam logic [REG_AW-1:0] REG_PERIOD = 10'd4;
  localparam logic [REG_AW-1:0] REG_TOLERANCE = 10'd5;
  localparam logic [REG_AW-1:0] REG_PRESET = 10'd6;
  localparam logic [REG_AW-1:0] REG_STICKY = 10'd7;
  localparam logic [REG_AW-1:0] REG_IRQ_EN = 10'd8;
  localparam logic [REG_AW-1:0] REG_DRIFT = 10'd9;
  localparam logic [REG_AW-1:0] REG_DRIFT_MIN = 10'd10;
  localparam logic [REG_AW-1:0] REG_DRIFT_MAX = 10'd11;
  localparam logic [REG_AW-1:0] REG_ACCEPT_CNT = 10'd12;
  localparam logic [REG_AW-1:0] REG_REJECT_CNT = 10'd13;
  localparam logic [REG_AW-1:0] REG_MISS_CNT = 10'd14;
  localparam logic [REG_AW-1:0] REG_DESYNC_CNT = 10'd15;

  localparam int unsigned CONFIG_MODE = 0;
  localparam int unsigned CONFIG_EDGE = 1;
  localparam int unsigned CMD_ARM = 0;
  localparam int unsigned CMD_STOP = 1;
  localparam int unsigned CMD_CLEAR = 2;
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_PRESET_PEND = 2;
  localparam int unsigned STATUS_DESYNC = 3;
  localparam int unsigned STATUS_LEVEL = 4;
  localparam int unsigned STATUS_DRIFT_VALID = 5;

  // Sticky flags and their interrupt mask bits.
  localparam int unsigned STICKY_W = 5;
  localparam int unsigned STICKY_ACCEPTED = 0;
  localparam int unsigned STICKY_REJECTED = 1;
  localparam int unsigned STICKY_MISSED = 2;
  localparam int unsigned STICKY_DESYNC = 3;
  localparam int unsigned STICKY_LOAD_LOST = 4;
endpackage
