// Loop stack checker for elver-seq: at most two active loops, properly
// nested, from the specification's zero-overhead loop rules. Bound into
// elver_seq_fetch, whose loop stack has no interface of its own.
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
    input logic               flush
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

  c_loop_depth_two :
  cover property (depth == DEPTH_W'(2));

  // Two ENDLOOPs in a row: both loops end in the same cycle, no flush.
  c_two_endloops_folded :
  cover property ((depth == DEPTH_W'(2)) && !flush ##1 (depth == '0));

endmodule
