// JTAG front end to the host command port: synchronized pins, TCK edge
// detection, TAP controller, instruction register, the BYPASS, IDCODE,
// STATUS, CMD and MBIST data registers, TDO, command frames over CMD and
// the memory BIST start.
module elver_jtag_tap
  import elver_jtag_pkg::*;
#(
    parameter logic [IDCODE_W-1:0] IDCODE_P = IDCODE_DEFAULT
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   jtag_tck_i,
    input  logic                                   jtag_tms_i,
    input  logic                                   jtag_tdi_i,
    input  logic                                   jtag_trst_ni,
    output logic                                   jtag_tdo_o,
    output logic                                   jtag_tdo_oe_o,
    // memory BIST: start pulse out, result vector in
    output logic                                   bist_start_o,
    input  logic              [MBIST_RESULT_W-1:0] bist_result_i,
           elver_cmd_if.front                      cmd
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BIT_CNT_W = $clog2(BYTE_W);
  localparam logic [BIT_CNT_W-1:0] BIT_FIRST = '0;
  localparam logic [BIT_CNT_W-1:0] BIT_LAST = BIT_CNT_W'(BYTE_W - 1);
  // One shifter serves every data register; the longest are IDCODE and
  // the memory BIST result, of one width.
  localparam int unsigned DR_W = IDCODE_W;

  // Synchronizer lanes. All four pins share one synchronizer of one depth
  // so that TMS and TDI stay aligned with the TCK edge that samples them.
  localparam int unsigned PIN_TCK = 0;
  localparam int unsigned PIN_TMS = 1;
  localparam int unsigned PIN_TDI = 2;
  localparam int unsigned PIN_TRST_N = 3;
  localparam int unsigned PIN_COUNT = 4;
  // Reset: TCK low, TMS and TDI high (their usual pull-ups), TRST_N low so
  // that the TAP stays in Test-Logic-Reset until the pin is seen.
  localparam logic [PIN_COUNT-1:0] PIN_RESET = 4'b0110;

  if (IDCODE_P[0] != 1'b1) begin : gen_idcode_check
    $fatal(1, "IDCODE_P bit 0 must be 1");
  end

  if (MBIST_RESULT_W != DR_W) begin : gen_mbist_width_check
    $fatal(1, "the memory BIST result register must be as wide as IDCODE");
  end

  // Data register selected by the instruction.
  typedef enum logic [2:0] {
    DR_SEL_BYPASS = 3'd0,
    DR_SEL_IDCODE = 3'd1,
    DR_SEL_CMD    = 3'd2,
    DR_SEL_STATUS = 3'd3,
    DR_SEL_MBIST  = 3'd4
  } dr_sel_e;

  logic       [PIN_COUNT-1:0] pins_sync;
  logic                       tck_sync;
  logic                       tms_sync;
  logic                       tdi_sync;
  logic                       test_reset;
  logic                       tck_prev_q;
  logic                       tck_rise;
  logic                       tck_fall;
  tap_state_e                 state;
  dr_sel_e                    dr_sel;

  logic                       sel_idcode;
  logic                       sel_cmd;
  logic                       sel_status;
  logic                       sel_mbist;
  logic                       sel_long;
  logic                       mbist_start;
  logic                       capture_dr;
  logic                       shift_dr;
  logic                       enter_update_dr;
  logic                       capture_ir;
  logic                       shift_ir;
  logic                       update_ir;
  logic                       shift_state;

  logic                       byte_done;
  logic       [   BYTE_W-1:0] byte_shifted;
  logic                       frame_start;
  logic                       frame_end;
  logic                       frame_error;

  logic       [     IR_W-1:0] ir_shift_q;
  logic       [     IR_W-1:0] instr_q;
  logic       [     DR_W-1:0] dr_shift_q;
  logic       [BIT_CNT_W-1:0] bit_count_q;
  logic                       frame_active_q;
  logic                       rx_valid_q;
  logic       [   BYTE_W-1:0] rx_byte_q;
  logic                       tdo_q;
  logic                       tdo_oe_q;
  logic                       bist_start_q;

  elver_sync #(
      .WIDTH      (PIN_COUNT),
      .RESET_VALUE(PIN_RESET)
  ) u_pin_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({jtag_trst_ni, jtag_tdi_i, jtag_tms_i, jtag_tck_i}),
      .q_o   (pins_sync)
  );

  assign tck_sync   = pins_sync[PIN_TCK];
  assign tms_sync   = pins_sync[PIN_TMS];
  assign tdi_sync   = pins_sync[PIN_TDI];
  assign test_reset = ~pins_sync[PIN_TRST_N];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tck_prev_q <= PIN_RESET[PIN_TCK];
    end else begin
      tck_prev_q <= tck_sync;
    end
  end

  // The test reset overrides every TCK edge.
  assign tck_rise = tck_sync & ~tck_prev_q & ~test_reset;
  assign tck_fall = ~tck_sync & tck_prev_q & ~test_reset;

  elver_jtag_tap_ctrl u_tap_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_reset_i(test_reset),
      .tck_rise_i  (tck_rise),
      .tms_i       (tms_sync),
      .state_o     (state)
  );

  // ------------------------------------------------------------ decode
  always_comb begin
    unique case (instr_q)
      IR_IDCODE: dr_sel = DR_SEL_IDCODE;
      IR_CMD:    dr_sel = DR_SEL_CMD;
      IR_STATUS: dr_sel = DR_SEL_STATUS;
      IR_MBIST:  dr_sel = DR_SEL_MBIST;
      IR_BYPASS: dr_sel = DR_SEL_BYPASS;
      // Every unused code selects BYPASS.
      default:   dr_sel = DR_SEL_BYPASS;
    endcase
  end

  assign sel_idcode = (dr_sel == DR_SEL_IDCODE);
  assign sel_cmd = (dr_sel == DR_SEL_CMD);
  assign sel_status = (dr_sel == DR_SEL_STATUS);
  assign sel_mbist = (dr_sel == DR_SEL_MBIST);
  // IDCODE and the memory BIST result shift as one 32-bit register.
  assign sel_long = sel_idcode | sel_mbist;

  assign capture_dr = tck_rise & (state == TAP_CAPTURE_DR);
  assign shift_dr = tck_rise & (state == TAP_SHIFT_DR);
  assign enter_update_dr = tck_rise & tms_sync & ((state == TAP_EXIT1_DR) | (state == TAP_EXIT2_DR));
  assign capture_ir = tck_rise & (state == TAP_CAPTURE_IR);
  assign shift_ir = tck_rise & (state == TAP_SHIFT_IR);
  // The instruction changes on the TCK fall in Update-IR, as the standard
  // has it; nothing samples it before the next rise.
  assign update_ir = tck_fall & (state == TAP_UPDATE_IR);
  assign shift_state = (state == TAP_SHIFT_IR) | (state == TAP_SHIFT_DR);

  // ------------------------------------------------------------ CMD frames
  // The byte completes on its eighth shift; the next byte to send is taken
  // in the same cycle, so it leaves on TDO after the following fall with no
  // gap bit.
  assign byte_shifted = {tdi_sync, dr_shift_q[BYTE_W-1:1]};
  assign byte_done = shift_dr & sel_cmd & (bit_count_q == BIT_LAST);
  assign frame_start = capture_dr & sel_cmd;
  assign frame_end = frame_active_q & enter_update_dr & (bit_count_q == BIT_FIRST);
  // Leaving mid-byte, or a test reset while a frame is open, discards it.
  assign frame_error = frame_active_q
                     & ((enter_update_dr & (bit_count_q != BIT_FIRST)) | test_reset);

  assign cmd.frame_start = frame_start;
  assign cmd.tx_load = frame_start | byte_done;
  assign cmd.rx_valid = rx_valid_q;
  assign cmd.rx_byte = rx_byte_q;
  assign cmd.frame_end = frame_end;
  assign cmd.frame_error = frame_error;
  // A lone JTAG front end never refuses a frame.
  assign cmd.refused = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_active_q <= 1'b0;
      bit_count_q    <= BIT_FIRST;
    end else if (frame_start) begin
      frame_active_q <= 1'b1;
      bit_count_q    <= BIT_FIRST;
    end else if (frame_end || frame_error) begin
      frame_active_q <= 1'b0;
      bit_count_q    <= BIT_FIRST;
    end else if (shift_dr && sel_cmd) begin
      bit_count_q <= bit_count_q + BIT_CNT_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_byte_q  <= '0;
    end else begin
      rx_valid_q <= byte_done;
      if (byte_done) begin
        rx_byte_q <= byte_shifted;
      end
    end
  end

  // ------------------------------------------------------------ data registers
  // TDI enters at the top of the selected register; bit 0 goes to TDO.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dr_shift_q <= '0;
    end else if (capture_dr) begin
      if (sel_idcode) begin
        dr_shift_q <= IDCODE_P;
      end else if (sel_mbist) begin
        dr_shift_q <= bist_result_i;
      end else if (sel_cmd || sel_status) begin
        dr_shift_q <= DR_W'(cmd.tx_byte);
      end else begin
        dr_shift_q <= '0;
      end
    end else if (shift_dr) begin
      if (sel_long) begin
        dr_shift_q <= {tdi_sync, dr_shift_q[DR_W-1:1]};
      end else if (byte_done) begin
        dr_shift_q <= DR_W'(cmd.tx_byte);
      end else if (sel_cmd || sel_status) begin
        dr_shift_q <= DR_W'(byte_shifted);
      end else begin
        dr_shift_q <= DR_W'(tdi_sync);
      end
    end
  end

  // ------------------------------------------------------------ instruction
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ir_shift_q <= '0;
    end else if (capture_ir) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (shift_ir) begin
      ir_shift_q <= {tdi_sync, ir_shift_q[IR_W-1:1]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      instr_q <= IR_IDCODE;
    end else if (test_reset || (state == TAP_TEST_LOGIC_RESET)) begin
      instr_q <= IR_IDCODE;
    end else if (update_ir) begin
      instr_q <= ir_shift_q;
    end
  end

  // ------------------------------------------------------------ TDO
  // TDO and its enable change only after a detected TCK fall; the test
  // reset releases the pin at once.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else if (test_reset) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else if (tck_fall) begin
      tdo_oe_q <= shift_state;
      if (state == TAP_SHIFT_IR) begin
        tdo_q <= ir_shift_q[0];
      end else if (state == TAP_SHIFT_DR) begin
        tdo_q <= dr_shift_q[0];
      end else begin
        tdo_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------------ memory BIST
  // The instruction is current from the fall in Update-IR; the rise that
  // then enters Run-Test/Idle starts a test. Re-entering Run-Test/Idle
  // from Update-DR starts nothing, so reading the result never restarts it.
  assign mbist_start = tck_rise & (state == TAP_UPDATE_IR) & ~tms_sync & (instr_q == IR_MBIST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bist_start_q <= 1'b0;
    end else begin
      bist_start_q <= mbist_start;
    end
  end

  assign bist_start_o = bist_start_q;
  assign jtag_tdo_o = tdo_q;
  assign jtag_tdo_oe_o = tdo_oe_q;

endmodule
