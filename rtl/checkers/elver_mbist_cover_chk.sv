// Test-plan cover points of the memory BIST (memory BIST page): every March
// element and background operated, a retention pause, a stop on the first
// fail, a run to the end with fails, and starts refused while the sequencer
// runs or a test runs. Bound into elver_mbist_top; never synthesized.
module elver_mbist_cover_chk
  import elver_mbist_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              seq_running_i,
    input logic              bist_start_i,
    input logic              apb_psel_i,
    input logic              apb_penable_i,
    input logic              apb_pwrite_i,
    input logic       [11:0] apb_paddr_i,
    input logic       [31:0] apb_pwdata_i,
    input logic              test_mode,
    // the controller's operation of this cycle and its position
    input logic              op_valid,
    input mbist_pos_t        op_pos,
    input logic       [31:0] result
);

  localparam logic [9:0] CTRL_WORD = 10'h000;
  // Result vector bits (memory BIST page, section 8).
  localparam int unsigned RES_DONE = 0;
  localparam int unsigned RES_STOPPED = 3;
  localparam int unsigned RES_COUNT_LSB = 28;

  logic apb_start;
  logic ended;
  assign apb_start = apb_psel_i && apb_penable_i && apb_pwrite_i && apb_paddr_i[11:2] == CTRL_WORD
      && apb_pwdata_i[0];

  logic op_gap_q;
  logic done_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_gap_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      op_gap_q <= test_mode && !op_valid;
      done_q   <= result[RES_DONE];
    end
  end
  assign ended = result[RES_DONE] && !done_q;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); cov_elem_m0 :
  cover property (op_valid && op_pos.elem == ELEM_W'(0));
  cov_elem_m1 :
  cover property (op_valid && op_pos.elem == ELEM_W'(1));
  cov_elem_m2 :
  cover property (op_valid && op_pos.elem == ELEM_W'(2));
  cov_elem_m3 :
  cover property (op_valid && op_pos.elem == ELEM_W'(3));
  cov_elem_m4 :
  cover property (op_valid && op_pos.elem == ELEM_W'(4));
  cov_elem_m5 :
  cover property (op_valid && op_pos.elem == ELEM_W'(5));
  cov_bg_solid :
  cover property (op_valid && op_pos.bg == BG_SOLID);
  cov_bg_checkerboard :
  cover property (op_valid && op_pos.bg == BG_CHECKER);
  cov_bg_column :
  cover property (op_valid && op_pos.bg == BG_COLUMN);
  // An operation after cycles without one: the end of a retention pause.
  cov_pause :
  cover property (test_mode && op_valid && op_gap_q);
  cov_stop_on_fail :
  cover property (ended && result[RES_STOPPED]);
  cov_run_to_end_with_fails :
  cover property (ended && !result[RES_STOPPED] && result[31:RES_COUNT_LSB] != '0);
  cov_refused_running_apb :
  cover property (apb_start && seq_running_i);
  cov_refused_running_jtag :
  cover property (bist_start_i && seq_running_i);
  cov_refused_busy :
  cover property ((apb_start || bist_start_i) && test_mode);
  cov_start_jtag :
  cover property (bist_start_i && !seq_running_i && !test_mode);
  cov_start_apb_and_jtag :
  cover property (apb_start && bist_start_i);

endmodule
