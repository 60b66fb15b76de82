// Core hook checker, from the specification, section 17: seq_busy_o is high
// exactly while RUNNING or in the cycle of an accepted RUN; no RUN is accepted
// under memory test nor in the two cycles after it; both memory owners see
// memory test while either test mode is high. Bound into elver_core.
module elver_seq_busy_chk
  import elver_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   seq_busy_o,
    input state_e ctrl_state,
    input logic   ctrl_run,
    input logic   ctrl_run_ok,
    input logic   prog_test_mode,
    input logic   cap_test_mode,
    input logic   fetch_mem_test,
    input logic   fifo_mem_test
);

  logic run_accepted;
  logic mem_test;
  assign run_accepted = ctrl_run && ctrl_run_ok;
  assign mem_test     = prog_test_mode || cap_test_mode;

  // Memory test in the two previous cycles: the first cycle with both test
  // modes low and the next one still refuse RUN.
  logic mem_test_q;
  logic mem_test_qq;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_test_q  <= 1'b0;
      mem_test_qq <= 1'b0;
    end else begin
      mem_test_q  <= mem_test;
      mem_test_qq <= mem_test_q;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_seq_busy :
  assert property (seq_busy_o == ((ctrl_state == ST_RUNNING) || run_accepted))
  else
    $error(
        "seq_busy_o %b with state %0d and RUN accepted %b", seq_busy_o, ctrl_state, run_accepted
    );

  a_mem_test_refuses_run :
  assert property (!(run_accepted && (mem_test || mem_test_q || mem_test_qq)))
  else $error("RUN accepted under memory test or in the two cycles after it");

  a_mem_test_owners :
  assert property (disable iff (1'b0) (fetch_mem_test == mem_test) && (fifo_mem_test == mem_test))
  else
    $error(
        "fetch or FIFO memory test %b %b, test modes %b %b",
        fetch_mem_test,
        fifo_mem_test,
        prog_test_mode,
        cap_test_mode
    );

  c_seq_busy_run_accepted :
  cover property (run_accepted && (ctrl_state != ST_RUNNING));

  c_run_refused_after_mem_test :
  cover property (ctrl_run && !mem_test && mem_test_qq);

endmodule
