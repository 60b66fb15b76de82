// Fetch unit checker for elver-seq: at most two active loops, properly
// nested, a third LOOP carrying an error, no fetch bubble while running, and
// no use of a program RAM word read on the edge that wrote its address.
// Bound into elver_seq_fetch, whose loop stack has no interface of its own.
module elver_seq_fetch_chk
  import elver_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               inner_valid,
    input logic [PROG_AW-1:0] inner_start,
    input logic [PROG_AW-1:0] inner_last,
    input logic               outer_valid,
    input logic [PROG_AW-1:0] outer_start,
    input logic [PROG_AW-1:0] outer_last,
    input logic               flush,
    // instruction stream to exec
    input logic               issue,
    input logic               d_valid,
    input logic [   PC_W-1:0] d_pc,
    // the word in flight (read last cycle, predecoded in this one)
    input logic               fly_valid,
    input logic [   PC_W-1:0] fly_pc,
    input logic               fly_written,
    input logic               fly_is_loop,
    input err_e               fly_err,
    // host access: a program write or read restarts the prefetch
    input logic               host_access,
    input logic               rd_pending,
    // the RAM read data of this cycle comes from a conflicting read
    input logic               ram_conflict
);

  localparam int unsigned DEPTH_W = 2;

  logic [DEPTH_W-1:0] depth;
  assign depth = DEPTH_W'(inner_valid) + DEPTH_W'(outer_valid);

  logic [DEPTH_W-1:0] depth_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      depth_q <= '0;
    end else begin
      depth_q <= depth;
    end
  end

  // Running as the fetch unit sees it: from the first issue after a restart
  // until the flush that stops the run. X may complete in any of these
  // cycles, so D must hold a word in every one of them.
  logic running_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (flush || host_access) begin
      running_q <= 1'b0;
    end else if (issue) begin
      running_q <= 1'b1;
    end
  end

  // The address being fetched lies inside every active loop body: ENDLOOP
  // words are folded, never fetched.
  logic in_inner;
  logic in_outer;
  assign in_inner = (PC_W'(inner_start) <= fly_pc) && (fly_pc < PC_W'(inner_last));
  assign in_outer = (PC_W'(outer_start) <= fly_pc) && (fly_pc < PC_W'(outer_last));

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_loop_depth_max :
  assert property (depth <= DEPTH_W'(LOOP_LEVELS))
  else $error("loop stack depth %0d above two", depth);

  a_loop_stack_packed :
  assert property (outer_valid |-> inner_valid)
  else $error("outer loop active without an inner loop");

  // One LOOP is predecoded per cycle at most.
  a_loop_push_one :
  assert property ((depth > depth_q) |-> (depth == depth_q + DEPTH_W'(1)))
  else $error("loop stack grew by more than one entry in a cycle");

  // A body holds at least one word; an inner loop lies inside its outer body
  // and ends strictly before the outer end.
  a_loop_body :
  assert property (inner_valid |-> (inner_start <= inner_last))
  else $error("inner loop start %0d after its end %0d", inner_start, inner_last);

  a_loop_outer_body :
  assert property (outer_valid |-> (outer_start <= outer_last))
  else $error("outer loop start %0d after its end %0d", outer_start, outer_last);

  a_loop_nested :
  assert property ((inner_valid && outer_valid) |->
      ((outer_start < inner_start) && (inner_last < outer_last)))
  else $error("inner loop not nested strictly inside the outer loop");

  a_fetch_in_inner :
  assert property (inner_valid |-> in_inner)
  else
    $error("fetch address %0d outside the inner loop %0d .. %0d", fly_pc, inner_start, inner_last);

  a_fetch_in_outer :
  assert property (outer_valid |-> in_outer)
  else
    $error("fetch address %0d outside the outer loop %0d .. %0d", fly_pc, outer_start, outer_last);

  // A LOOP predecoded with two loops active carries an error (LOOP_DEPTH
  // unless one of higher priority applies), so it never issues.
  a_loop_third_level_error :
  assert property ((fly_valid && fly_is_loop && inner_valid && outer_valid) |->
      (fly_err != ERR_NONE))
  else $error("LOOP at a third nesting level predecoded without an error");

  // ------------------------------------------------------ no fetch bubble

  a_fetch_no_bubble :
  assert property (running_q |-> d_valid)
  else $error("fetch bubble: D empty while running");

  a_fetch_run_word0 :
  assert property ((issue && !running_q) |-> (d_pc == '0))
  else $error("first instruction of a run is word %0d, not word 0", d_pc);

  a_fetch_idle_word0 :
  assert property ((!running_q && d_valid) |-> (d_pc == '0))
  else $error("idle prefetch holds word %0d in D, not word 0", d_pc);

  // ----------------------------------------------- RAM read conflicts

  // A word read on the edge that wrote its address is undefined: it must
  // not be predecoded into D or the loop stack, nor answer a host read.
  a_fetch_no_conflict_word :
  assert property (!(ram_conflict && fly_valid && fly_written))
  else $error("program word %0d read on the edge that wrote it is predecoded", fly_pc);

  a_host_read_no_conflict_word :
  assert property (!(ram_conflict && rd_pending && fly_written))
  else $error("READ_WORD answered with a word read on the edge that wrote it");

  c_loop_depth_two :
  cover property (depth == DEPTH_W'(2));

  c_loop_third_level :
  cover property (fly_valid && fly_is_loop && inner_valid && outer_valid);

  c_fetch_conflict_dropped :
  cover property (ram_conflict && !fly_valid);

  // Two ENDLOOPs in a row: both loops end in the same cycle, no flush.
  c_two_endloops_folded :
  cover property ((depth == DEPTH_W'(2)) && !flush ##1 (depth == '0));

endmodule
