// IEEE 1149.1 TAP controller, all sixteen states, in the core clock domain:
// the state advances on a detected TCK rise; the test reset forces
// Test-Logic-Reset at once.
module elver_jtag_tap_ctrl
  import elver_jtag_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       test_reset_i,
    input  logic       tck_rise_i,
    input  logic       tms_i,
    output tap_state_e state_o
);

  tap_state_e state_q;
  tap_state_e state_next;

  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_next = tms_i ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_next = tms_i ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR:        state_next = tms_i ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_next = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_next = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_next = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_next = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_next = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_next = tms_i ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR:        state_next = tms_i ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_next = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_next = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_next = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_next = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_next = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_next = tms_i ? TAP_SELECT_DR : TAP_RUN_TEST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else if (test_reset_i) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else if (tck_rise_i) begin
      state_q <= state_next;
    end
  end

  assign state_o = state_q;

endmodule
