// Capture FIFO checker: pointer order, occupancy bound, the acceptance rules,
// whole TSTAMP pairs, no record lost without OVERFLOW and the dropped count,
// the clears (CLEAR_FIFO and every memory test cycle) and no use of a RAM word
// read on the edge that wrote it (specification, sections 8 and 17). Bound
// into elver_cap_fifo; reads its pointers.
module elver_cap_fifo_chk
  import elver_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           push_valid,
    input logic                           push_pair_first,
    input logic                           push_pair_second,
    input logic                           capr_take,
    input logic                           capr_commit,
    input logic                           capr_rewind,
    input logic                           capr_clear_fifo,
    // either memory of the core is under memory test
    input logic                           mem_test,
    input logic                           capr_flush,
    input logic                           capr_clear_flags,
    input logic                           capr_head_valid,
    input logic [$clog2(CAP_DEPTH)+1-1:0] capr_level,
    input logic                           capr_overflow,
    input logic [            COUNT_W-1:0] capr_dropped_count,
    input logic                           capr_pending,
    input logic [$clog2(CAP_DEPTH)+1-1:0] wr_ptr,
    input logic [$clog2(CAP_DEPTH)+1-1:0] rd_ptr,
    input logic [$clog2(CAP_DEPTH)+1-1:0] cm_ptr,
    input logic [$clog2(CAP_DEPTH)+1-1:0] cm_ptr_next,
    input logic                           ram_we,
    input logic                           ram_conflict
);

  localparam int unsigned PTR_W = $clog2(CAP_DEPTH) + 1;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;
  localparam logic [PTR_W-1:0] DEPTH_PTR = PTR_W'(CAP_DEPTH);
  localparam logic [LEVEL_W-1:0] DEPTH_LEVEL = LEVEL_W'(CAP_DEPTH);
  localparam logic [LEVEL_W-1:0] PAIR_ROOM = LEVEL_W'(CAP_DEPTH - 2);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W:0] ONE_LOST = (COUNT_W + 1)'(1);
  localparam logic [COUNT_W:0] PAIR_LOST = (COUNT_W + 1)'(2);

  // A record is stored when the RAM takes it.
  logic stored;
  assign stored = ram_we;

  // The FIFO is cleared by the host's CLEAR_FIFO and in every cycle of a
  // memory test, which keeps OVERFLOW and the dropped count.
  logic clear;
  assign clear = capr_clear_fifo || mem_test;

  logic single_push;
  assign single_push = push_valid && !push_pair_first && !push_pair_second;

  // Committed occupancy seen by a push: a commit of a taken record in the
  // same cycle frees its slot ("level - c").
  logic [LEVEL_W-1:0] level_free;
  assign level_free = capr_level - LEVEL_W'(capr_commit && capr_pending);

  // Reference dropped count and OVERFLOW: a single record dropped counts
  // one, a pair dropped at its coarse push two; a push in a CLEAR_FIFO cycle
  // or a memory test cycle is discarded, not counted; CLEAR_FLAGS clears
  // first, then the event of its cycle counts; the count saturates.
  logic [COUNT_W-1:0] lost_q;
  logic               any_lost_q;
  logic               pair_stored_q;
  logic               lost_single;
  logic               lost_pair;
  logic [COUNT_W-1:0] lost_base;
  logic [  COUNT_W:0] lost_sum;
  assign lost_single = single_push && !clear && !stored;
  assign lost_pair = push_pair_first && !clear && !stored;
  assign lost_base = capr_clear_flags ? '0 : lost_q;
  assign lost_sum = {1'b0, lost_base} + (lost_pair ? PAIR_LOST : lost_single ? ONE_LOST : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q        <= '0;
      any_lost_q    <= 1'b0;
      pair_stored_q <= 1'b0;
    end else begin
      lost_q        <= lost_sum[COUNT_W] ? COUNT_MAX : lost_sum[COUNT_W-1:0];
      any_lost_q    <= (any_lost_q && !capr_clear_flags) || lost_single || lost_pair;
      pair_stored_q <= push_pair_first && stored;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ------------------------------------------------------------ pointers

  a_fifo_ptr_order_read :
  assert property (PTR_W'(rd_ptr - cm_ptr) <= PTR_W'(wr_ptr - cm_ptr))
  else $error("FIFO read pointer %0d outside commit %0d .. write %0d", rd_ptr, cm_ptr, wr_ptr);

  a_fifo_ptr_order_write :
  assert property (PTR_W'(wr_ptr - cm_ptr) <= DEPTH_PTR)
  else $error("FIFO write pointer %0d more than CAP_DEPTH past commit %0d", wr_ptr, cm_ptr);

  a_fifo_level_max :
  assert property (capr_level <= DEPTH_LEVEL)
  else $error("FIFO level %0d above CAP_DEPTH", capr_level);

  a_fifo_level_ptrs :
  assert property (capr_level == LEVEL_W'(wr_ptr - cm_ptr))
  else $error("FIFO level %0d differs from write - commit pointer", capr_level);

  a_fifo_head_stored :
  assert property (capr_head_valid |-> (rd_ptr != wr_ptr))
  else $error("FIFO head valid with no unread record");

  a_fifo_store_free_slot :
  assert property (stored |-> (PTR_W'(wr_ptr - cm_ptr_next) < DEPTH_PTR))
  else $error("FIFO record written over an uncommitted one");

  // ----------------------------------------------------- acceptance rules

  a_fifo_accept_single :
  assert property ((single_push && !clear) |-> (stored == (level_free < DEPTH_LEVEL)))
  else $error("single record stored=%0b at level %0d", stored, level_free);

  a_fifo_accept_pair :
  assert property ((push_pair_first && !clear) |-> (stored == (level_free <= PAIR_ROOM)))
  else $error("TSTAMP pair stored=%0b at level %0d", stored, level_free);

  a_fifo_pair_whole :
  assert property ((push_pair_second && !clear) |-> (stored == pair_stored_q))
  else $error("TSTAMP pair split: coarse and fine record decided apart");

  a_fifo_clear_no_store :
  assert property (clear |-> !stored)
  else $error("record stored in a CLEAR_FIFO or memory test cycle");

  a_fifo_clear_empties :
  assert property (clear |=> ((capr_level == '0) && !capr_head_valid && !capr_pending))
  else $error("FIFO not empty after a CLEAR_FIFO or memory test cycle");

  a_fifo_flush :
  assert property (capr_flush == clear)
  else $error("flush %b, CLEAR_FIFO %b, memory test %b", capr_flush, capr_clear_fifo, mem_test);

  // ---------------------------------------------------- nothing lost

  a_fifo_dropped_count :
  assert property (capr_dropped_count == lost_q)
  else $error("dropped count %0d, %0d records lost", capr_dropped_count, lost_q);

  a_fifo_overflow_flag :
  assert property (capr_overflow == any_lost_q)
  else $error("OVERFLOW %0d differs from records lost since the last clear", capr_overflow);

  // ------------------------------------------------- RAM read conflicts

  a_fifo_head_no_conflict :
  assert property (!(capr_head_valid && ram_conflict))
  else $error("FIFO head shows a word read on the edge that wrote its address");

  // ---------------------------------------------------------- covers

  c_fifo_single_dropped :
  cover property (lost_single);

  c_fifo_pair_dropped :
  cover property (lost_pair);

  c_fifo_pair_stored :
  cover property (push_pair_second && stored);

  c_fifo_store_at_full_commit :
  cover property (single_push && stored && (capr_level == DEPTH_LEVEL));

  c_fifo_clear_fine_push :
  cover property (push_pair_second && capr_clear_fifo && pair_stored_q);

  c_fifo_mem_test_clear :
  cover property (mem_test && !capr_clear_fifo && $past(capr_level != '0));

  c_fifo_rewind_taken :
  cover property (capr_rewind && capr_pending);

  c_fifo_take_and_commit :
  cover property (capr_take && capr_head_valid && capr_commit && capr_pending);

  c_fifo_conflict_masked :
  cover property (ram_conflict && !capr_head_valid);

endmodule
