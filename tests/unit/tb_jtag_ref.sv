// Cycle reference of the JTAG front end, written from the JTAG page: pin
// synchronizers, detected TCK edges, the sixteen-state TAP, IR, data
// registers, TDO, the command-port events of CMD frames and the MBIST start
// and result register. Where the page is silent: STATUS takes tx_byte at its
// Capture-DR rise with no port event.
module tb_jtag_ref #(
    parameter logic [31:0] IDCODE_P = 32'h1455_3001
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tck,
    input  logic        tms,
    input  logic        tdi,
    input  logic        trst_n,
    // byte the host side presents in this cycle (taken at a tx_load)
    input  logic [ 7:0] tx_byte,
    // memory BIST result vector of this cycle (taken in Capture-DR)
    input  logic [31:0] bist_result,
    output logic        exp_bist_start,
    output logic        exp_tdo,
    output logic        exp_tdo_oe,
    output logic        exp_frame_start,
    output logic        exp_tx_load,
    output logic        exp_rx_valid,
    output logic [ 7:0] exp_rx_byte,
    output logic        exp_frame_end,
    output logic        exp_frame_error,
    // observability for the benches: state, instruction, frame, bit count,
    // detected edges and test reset of the current cycle
    output logic [ 3:0] state,
    output logic [ 3:0] instruction,
    output logic        in_frame,
    output logic [ 2:0] bit_count,
    output logic        rise,
    output logic        fall,
    output logic        test_reset
);
  import elver_jtag_tap_ref_pkg::*;

  // Instruction codes, section "Instructions"; every other code is BYPASS.
  localparam logic [3:0] INSTR_IDCODE = 4'h1;
  localparam logic [3:0] INSTR_CMD = 4'h2;
  localparam logic [3:0] INSTR_STATUS = 4'h3;
  localparam logic [3:0] INSTR_MBIST = 4'h4;
  localparam logic [3:0] IR_CAPTURE = 4'b0001;

  // Two-flop synchronizers (first and second flop) and the TCK edge flop.
  logic        tck_meta;
  logic        tck_sync;
  logic        tck_prev;
  logic        tms_meta;
  logic        tms_sync;
  logic        tdi_meta;
  logic        tdi_sync;
  logic        trst_meta;
  logic        trst_sync;

  logic [ 3:0] state_q;
  logic [ 3:0] instr_q;
  logic [ 3:0] ir_shift_q;
  // One shift register stands for the selected DR: only one is selected
  // between a Capture-DR and the next Update-IR.
  logic [31:0] dr_q;
  logic [ 2:0] bit_count_q;
  logic        frame_q;
  logic        tdo_q;
  logic        tdo_oe_q;
  logic        rx_valid_q;
  logic [ 7:0] rx_byte_q;
  logic        bist_start_q;

  logic        is_cmd;
  logic        leave_dr;

  always_comb begin
    test_reset = !trst_sync;
    rise = tck_sync && !tck_prev && !test_reset;
    fall = !tck_sync && tck_prev && !test_reset;
    is_cmd = instr_q == INSTR_CMD;
    leave_dr = rise && tms_sync && (state_q == ST_EXIT1_DR || state_q == ST_EXIT2_DR)
        && is_cmd && frame_q;
    exp_frame_start = rise && state_q == ST_CAPTURE_DR && is_cmd;
    exp_tx_load = exp_frame_start || (rise && state_q == ST_SHIFT_DR && is_cmd
        && bit_count_q == 3'd7);
    exp_frame_end = leave_dr && bit_count_q == 3'd0;
    exp_frame_error = (leave_dr && bit_count_q != 3'd0) || (test_reset && frame_q);
    exp_tdo = tdo_q;
    exp_tdo_oe = tdo_oe_q;
    exp_rx_valid = rx_valid_q;
    exp_rx_byte = rx_byte_q;
    exp_bist_start = bist_start_q;
    state = state_q;
    instruction = instr_q;
    in_frame = frame_q;
    bit_count = bit_count_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tck_meta <= 1'b0;
      tck_sync <= 1'b0;
      tck_prev <= 1'b0;
      tms_meta <= 1'b1;
      tms_sync <= 1'b1;
      tdi_meta <= 1'b1;
      tdi_sync <= 1'b1;
      trst_meta <= 1'b0;
      trst_sync <= 1'b0;
      state_q <= ST_RESET;
      instr_q <= INSTR_IDCODE;
      ir_shift_q <= 4'd0;
      dr_q <= 32'd0;
      bit_count_q <= 3'd0;
      frame_q <= 1'b0;
      tdo_q <= 1'b0;
      tdo_oe_q <= 1'b0;
      rx_valid_q <= 1'b0;
      rx_byte_q <= 8'd0;
      bist_start_q <= 1'b0;
    end else begin
      // MBIST start: the detected rise in Update-IR with TMS 0 (entering
      // Run-Test/Idle) while MBIST is the instruction; high in the next
      // cycle only (JTAG page, section 11).
      bist_start_q <= rise && state_q == ST_UPDATE_IR && !tms_sync && instr_q == INSTR_MBIST;
      tck_meta <= tck;
      tck_sync <= tck_meta;
      tck_prev <= tck_sync;
      tms_meta <= tms;
      tms_sync <= tms_meta;
      tdi_meta <= tdi;
      tdi_sync <= tdi_meta;
      trst_meta <= trst_n;
      trst_sync <= trst_meta;
      rx_valid_q <= 1'b0;
      if (test_reset) begin
        state_q  <= ST_RESET;
        instr_q  <= INSTR_IDCODE;
        tdo_q    <= 1'b0;
        tdo_oe_q <= 1'b0;
        frame_q  <= 1'b0;
      end else begin
        if (rise) begin
          state_q <= tap_successor(state_q, tms_sync);
          case (state_q)
            ST_CAPTURE_IR: ir_shift_q <= IR_CAPTURE;
            ST_SHIFT_IR: ir_shift_q <= {tdi_sync, ir_shift_q[3:1]};
            ST_CAPTURE_DR: begin
              case (instr_q)
                INSTR_IDCODE: dr_q <= IDCODE_P;
                INSTR_CMD: begin
                  dr_q[7:0] <= tx_byte;
                  bit_count_q <= 3'd0;
                  frame_q <= 1'b1;
                end
                INSTR_STATUS: dr_q[7:0] <= tx_byte;
                INSTR_MBIST: dr_q <= bist_result;
                default: dr_q[0] <= 1'b0;
              endcase
            end
            ST_SHIFT_DR: begin
              case (instr_q)
                INSTR_IDCODE, INSTR_MBIST: dr_q <= {tdi_sync, dr_q[31:1]};
                INSTR_STATUS: dr_q[7:0] <= {tdi_sync, dr_q[7:1]};
                INSTR_CMD: begin
                  bit_count_q <= bit_count_q + 3'd1;
                  if (bit_count_q == 3'd7) begin
                    dr_q[7:0]  <= tx_byte;
                    rx_valid_q <= 1'b1;
                    rx_byte_q  <= {tdi_sync, dr_q[7:1]};
                  end else begin
                    dr_q[7:0] <= {tdi_sync, dr_q[7:1]};
                  end
                end
                default: dr_q[0] <= tdi_sync;
              endcase
            end
            default: ;
          endcase
          if (exp_frame_end || exp_frame_error) frame_q <= 1'b0;
        end
        if (fall) begin
          tdo_oe_q <= state_q == ST_SHIFT_IR || state_q == ST_SHIFT_DR;
          if (state_q == ST_SHIFT_IR) tdo_q <= ir_shift_q[0];
          else if (state_q == ST_SHIFT_DR) tdo_q <= dr_q[0];
          else tdo_q <= 1'b0;
          if (state_q == ST_UPDATE_IR) instr_q <= ir_shift_q;
        end
        // Test-Logic-Reset holds IDCODE in every cycle there.
        if (state_q == ST_RESET) instr_q <= INSTR_IDCODE;
      end
    end
  end

endmodule
