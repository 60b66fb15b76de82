// JTAG front end definitions: TAP state codes, instruction register length
// and codes, default IDCODE, memory BIST result width.
package elver_jtag_pkg;

  // TAP controller states; the codes are those the JTAG page tabulates, so
  // that waveforms read the same as the specification.
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR        = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR        = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'hA,
    TAP_PAUSE_IR         = 4'hB,
    TAP_RUN_TEST_IDLE    = 4'hC,
    TAP_UPDATE_IR        = 4'hD,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_TEST_LOGIC_RESET = 4'hF
  } tap_state_e;

  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_CMD = 4'h2;
  localparam logic [IR_W-1:0] IR_STATUS = 4'h3;
  // Memory BIST in the style of RUNBIST: starts a test on entering
  // Run-Test/Idle from Update-IR and selects the BIST result register.
  localparam logic [IR_W-1:0] IR_MBIST = 4'h4;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  // Capture-IR value: the two low bits are 01, as IEEE 1149.1 requires.
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;

  localparam int unsigned IDCODE_W = 32;
  // Version 1, part number 0x4553 ("ES"), manufacturer field a placeholder.
  localparam logic [IDCODE_W-1:0] IDCODE_DEFAULT = 32'h1455_3001;

  localparam int unsigned MBIST_RESULT_W = 32;

endpackage
