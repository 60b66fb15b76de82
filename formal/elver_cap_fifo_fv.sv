// Formal harness: capture FIFO pointer order, occupancy bound, whole TSTAMP
// pairs, no record lost without OVERFLOW and the dropped count, and a flush
// (CLEAR_FIFO or memory test) that leaves nothing taken, around
// elver_cap_fifo with a free reader, a free memory test and a push side
// shaped like exec's.
module elver_cap_fifo_fv
  import elver_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  push_req,
    input logic                  pair_req,
    input logic [     TAG_W-1:0] push_tag,
    input logic [ PAYLOAD_W-1:0] push_payload,
    input logic                  take,
    input logic                  commit,
    input logic                  rewind,
    input logic                  clear_fifo,
    input logic                  clear_flags,
    // Memory test of either memory, and the capture memory's test port.
    input logic                  prog_test_mode,
    input logic                  cap_test_mode,
    input logic                  test_we,
    input logic [    CAP_AW-1:0] test_waddr,
    input logic [CAP_PHYS_W-1:0] test_wdata,
    input logic [    CAP_AW-1:0] test_raddr
);

  localparam int unsigned ADDR_W = $clog2(CAP_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;
  localparam logic [PTR_W-1:0] DEPTH_PTR = PTR_W'(CAP_DEPTH);
  localparam logic [LEVEL_W-1:0] DEPTH_LEVEL = LEVEL_W'(CAP_DEPTH);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W:0] ONE_LOST = (COUNT_W + 1)'(1);
  localparam logic [COUNT_W:0] PAIR_LOST = (COUNT_W + 1)'(2);

  logic cap_avail_o;

  elver_push_if push_bus ();
  elver_capr_if capr_bus ();

  // Exec's push protocol (specification section 5, TSTAMP; section 8, one
  // push a cycle): the fine record of a pair always follows its coarse
  // record in the next cycle, and nothing else is pushed in that cycle.
  logic pair_pending_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_pending_q <= 1'b0;
    end else begin
      pair_pending_q <= push_bus.pair_first;
    end
  end

  assign push_bus.push        = pair_pending_q || push_req;
  assign push_bus.pair_first  = !pair_pending_q && push_req && pair_req;
  assign push_bus.pair_second = pair_pending_q;
  assign push_bus.tag         = push_tag;
  assign push_bus.payload     = push_payload;

  assign capr_bus.take        = take;
  assign capr_bus.commit      = commit;
  assign capr_bus.rewind      = rewind;
  assign capr_bus.clear_fifo  = clear_fifo;
  assign capr_bus.clear_flags = clear_flags;

  // Outputs that no property here reads; the instance stays complete.
  logic unused_outputs;
  assign unused_outputs = ^{capr_bus.head_record, cap_avail_o, mtest_bus.rdata};

  elver_mtest_if #(
      .AW(CAP_AW),
      .DW(CAP_PHYS_W)
  ) mtest_bus ();

  // A memory test may run in any cycle (specification, section 17): the
  // capture memory's test port is free, and the FIFO sees a memory test
  // while either memory's test mode is high, as elver_core wires it.
  logic mem_test;
  assign mem_test = prog_test_mode || cap_test_mode;
  assign mtest_bus.test_mode = cap_test_mode;
  assign mtest_bus.we = test_we;
  assign mtest_bus.waddr = test_waddr;
  assign mtest_bus.wdata = test_wdata;
  assign mtest_bus.raddr = test_raddr;

  // The FIFO's clear: CLEAR_FIFO, or a memory test, which holds the FIFO
  // empty as by a CLEAR_FIFO in every cycle (sections 8 and 17).
  logic clear;
  assign clear = clear_fifo || mem_test;

  elver_cap_fifo u_cap_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push       (push_bus.sink),
      .capr       (capr_bus.fifo),
      .cap_avail_o(cap_avail_o),
      .mtest      (mtest_bus.ram),
      .mem_test_i (mem_test)
  );

  // The pointers and the RAM ports, read by hierarchical reference: the
  // pointer order is a property of the unit's own bookkeeping.
  logic [ PTR_W-1:0] wr_ptr;
  logic [ PTR_W-1:0] rd_ptr;
  logic [ PTR_W-1:0] cm_ptr;
  logic [ PTR_W-1:0] cm_ptr_next;
  logic [ PTR_W-1:0] rd_ptr_next;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [ADDR_W-1:0] ram_raddr;
  assign wr_ptr      = u_cap_fifo.wr_ptr_q;
  assign rd_ptr      = u_cap_fifo.rd_ptr_q;
  assign cm_ptr      = u_cap_fifo.cm_ptr_q;
  assign cm_ptr_next = u_cap_fifo.cm_ptr_next;
  assign rd_ptr_next = u_cap_fifo.rd_ptr_next;
  assign ram_we      = u_cap_fifo.u_ram.we_i;
  assign ram_waddr   = u_cap_fifo.u_ram.waddr_i;
  assign ram_raddr   = u_cap_fifo.u_ram.raddr_i;

  // A record is stored when the RAM takes it.
  logic stored;
  assign stored = ram_we;

  logic single_push;
  assign single_push = push_bus.push && !push_bus.pair_first && !push_bus.pair_second;

  // Committed occupancy seen by a push: a commit of a taken record in the
  // same cycle frees its slot (section 8, "level - c").
  logic [LEVEL_W-1:0] level_free;
  assign level_free = capr_bus.level - LEVEL_W'(capr_bus.commit && capr_bus.pending);

  // Ghost dropped count, from section 8: a single record dropped counts one,
  // a pair dropped at its coarse push counts two, a push in the cycle of a
  // clear (CLEAR_FIFO or memory test) is discarded and not counted;
  // CLEAR_FLAGS clears first, then the event of its cycle counts; the count
  // saturates. A memory test keeps OVERFLOW and the count.
  logic [COUNT_W-1:0] lost_q;
  logic               any_lost_q;
  logic [COUNT_W-1:0] lost_base;
  logic [  COUNT_W:0] lost_sum;
  logic               lost_single;
  logic               lost_pair;
  assign lost_single = single_push && !clear && !stored;
  assign lost_pair = push_bus.pair_first && !clear && !stored;
  assign lost_base = clear_flags ? '0 : lost_q;
  assign lost_sum = {1'b0, lost_base} + (lost_pair ? PAIR_LOST : lost_single ? ONE_LOST : '0);

  // The coarse record's fate, for the fine record in the next cycle.
  logic pair_stored_q;
  // The RAM read of the last edge hit the address written on that edge.
  logic conflict_q;
  // The last cycle was a clear.
  logic clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q        <= '0;
      any_lost_q    <= 1'b0;
      pair_stored_q <= 1'b0;
      conflict_q    <= 1'b0;
      clear_q       <= 1'b0;
    end else begin
      lost_q        <= lost_sum[COUNT_W] ? COUNT_MAX : lost_sum[COUNT_W-1:0];
      any_lost_q    <= (any_lost_q && !clear_flags) || lost_single || lost_pair;
      pair_stored_q <= push_bus.pair_first && stored;
      conflict_q    <= ram_we && (ram_waddr == ram_raddr);
      clear_q       <= clear;
    end
  end

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      // Pointer order commit <= read <= write, at most CAP_DEPTH apart.
      a_ptr_order_read : assert (PTR_W'(rd_ptr - cm_ptr) <= PTR_W'(wr_ptr - cm_ptr));
      a_ptr_order_write : assert (PTR_W'(wr_ptr - cm_ptr) <= DEPTH_PTR);
      // The head shows a record only while one is stored and not yet taken.
      a_head_stored : assert (!capr_bus.head_valid || (rd_ptr != wr_ptr));
      a_level_max : assert (capr_bus.level <= DEPTH_LEVEL);
      a_level_ptrs : assert (capr_bus.level == LEVEL_W'(wr_ptr - cm_ptr));
      // A record is written only into a slot that holds no uncommitted one.
      a_store_free_slot : assert (!stored || (PTR_W'(wr_ptr - cm_ptr_next) < DEPTH_PTR));
      // Acceptance rules of section 8, both ways.
      a_accept_single : assert (!(single_push && !clear) || (stored == (level_free < DEPTH_LEVEL)));
      a_accept_pair :
      assert (!(push_bus.pair_first && !clear)
          || (stored == (level_free <= DEPTH_LEVEL - LEVEL_W'(2))));
      // A TSTAMP pair is stored or dropped whole.
      a_pair_whole : assert (!(push_bus.pair_second && !clear) || (stored == pair_stored_q));
      a_cleared_no_store : assert (!clear || !stored);
      // flush is the FIFO's clear, so that both readers see every taken
      // record go; after it nothing is stored, taken or at the head.
      a_flush_clear : assert (capr_bus.flush == clear);
      a_flush_empties :
      assert (!clear_q || ((capr_bus.level == '0) && !capr_bus.pending && !capr_bus.head_valid));
      // No record lost without OVERFLOW and the dropped count.
      a_dropped_count : assert (capr_bus.dropped_count == lost_q);
      a_overflow_flag : assert (capr_bus.overflow == any_lost_q);
      // The head never shows a word read on the edge that wrote its address.
      a_head_no_conflict : assert (!(capr_bus.head_valid && conflict_q));
      // Reachability of the antecedents, for the cover task.
      c_full : cover (capr_bus.level == DEPTH_LEVEL);
      c_single_dropped : cover (lost_single);
      c_pair_dropped : cover (lost_pair);
      c_pair_stored : cover (push_bus.pair_second && stored);
      c_pair_fits_exactly :
      cover (push_bus.pair_first && stored && (level_free == DEPTH_LEVEL - LEVEL_W'(2)));
      c_push_commit_full : cover (single_push && stored && (capr_bus.level == DEPTH_LEVEL));
      c_clear_fine_push : cover (push_bus.pair_second && clear && pair_stored_q);
      c_mem_test_taken : cover (mem_test && !clear_fifo && capr_bus.pending);
      c_rewind_taken : cover (rewind && capr_bus.pending && (capr_bus.level > LEVEL_W'(1)));
      c_conflict_read : cover (conflict_q);
    end
  end

endmodule
