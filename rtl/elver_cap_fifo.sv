// Capture FIFO: CAP_DEPTH records in a synchronous RAM, drop-newest on full
// with sticky overflow and dropped count, first-word-fall-through head with
// speculative take, commit and rewind; held empty during a memory test.
module elver_cap_fifo
  import elver_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
           elver_push_if.sink push,
           elver_capr_if.fifo capr,
    output logic              cap_avail_o,
           elver_mtest_if.ram mtest,
    // either memory of the core is under memory test
    input  logic              mem_test_i
);

  // Pointers carry one bit more than the address so that a full FIFO and an
  // empty one differ.
  localparam int unsigned ADDR_W = $clog2(CAP_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] SINGLE_LIMIT = PTR_W'(CAP_DEPTH - 1);
  localparam logic [PTR_W-1:0] PAIR_LIMIT = PTR_W'(CAP_DEPTH - 2);
  localparam logic [COUNT_W:0] ONE_DROP = (COUNT_W + 1)'(1);
  localparam logic [COUNT_W:0] PAIR_DROPS = (COUNT_W + 1)'(2);

  // Write, speculative read and commit pointers: cm <= rd <= wr.
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] cm_ptr_q;
  logic [  PTR_W-1:0] level_q;
  logic               cap_avail_q;
  logic               head_valid_q;
  logic               overflow_q;
  logic [COUNT_W-1:0] dropped_count_q;
  logic               drop_pending_q;
  logic               pair_second_accept_q;

  logic               clear;
  logic               commit_ok;
  logic               take_ok;
  logic [  PTR_W-1:0] level_free;
  logic               single_fits;
  logic               pair_fits;
  logic               accept;
  logic               drop;
  logic [  COUNT_W:0] drop_sum;
  logic [COUNT_W-1:0] dropped_base;
  logic [  PTR_W-1:0] wr_ptr_next;
  logic [  PTR_W-1:0] rd_ptr_next;
  logic [  PTR_W-1:0] cm_ptr_next;
  logic [  PTR_W-1:0] level_next;
  logic [  REC_W-1:0] write_record;
  logic [  REC_W-1:0] ram_rdata;

  // A memory test owns the RAM: the FIFO is cleared in every cycle of it, as
  // by CLEAR_FIFO, and keeps OVERFLOW and the dropped count.
  assign clear       = capr.clear_fifo | mem_test_i;

  // A commit needs a taken record and a take needs a visible head, so the
  // pointer order cannot break whatever the reader does.
  assign commit_ok   = capr.commit && (rd_ptr_q != cm_ptr_q);
  assign take_ok     = capr.take && head_valid_q;

  // Occupancy as seen by a push: a commit in the same cycle frees its slot.
  assign level_free  = level_q - PTR_W'(commit_ok);
  assign single_fits = level_free <= SINGLE_LIMIT;
  assign pair_fits   = level_free <= PAIR_LIMIT;

  // The second record of a TSTAMP pair follows the decision taken at the
  // first, so a pair is always stored or dropped whole. A clear discards
  // the push of its own cycle and is neither an acceptance nor a drop.
  always_comb begin
    accept = 1'b0;
    drop   = 1'b0;
    if (push.push && !clear) begin
      if (push.pair_first) begin
        accept = pair_fits;
        drop   = !pair_fits;
      end else if (push.pair_second) begin
        accept = pair_second_accept_q;
      end else begin
        accept = single_fits;
        drop   = !single_fits;
      end
    end
  end

  assign wr_ptr_next  = clear ? '0 : wr_ptr_q + PTR_W'(accept);
  assign cm_ptr_next  = clear ? '0 : cm_ptr_q + PTR_W'(commit_ok);
  assign rd_ptr_next  = clear ? '0 : capr.rewind ? cm_ptr_next : rd_ptr_q + PTR_W'(take_ok);
  assign level_next   = wr_ptr_next - cm_ptr_next;

  // Flags: a clear takes effect first, then the event of the same cycle.
  assign dropped_base = capr.clear_flags ? '0 : dropped_count_q;
  assign drop_sum     = {1'b0, dropped_base} + (push.pair_first ? PAIR_DROPS : ONE_DROP);

  assign write_record = {push.tag, 1'b1, drop_pending_q, 2'b00, push.payload};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q             <= '0;
      rd_ptr_q             <= '0;
      cm_ptr_q             <= '0;
      level_q              <= '0;
      cap_avail_q          <= 1'b0;
      head_valid_q         <= 1'b0;
      overflow_q           <= 1'b0;
      dropped_count_q      <= '0;
      drop_pending_q       <= 1'b0;
      pair_second_accept_q <= 1'b0;
    end else begin
      wr_ptr_q             <= wr_ptr_next;
      rd_ptr_q             <= rd_ptr_next;
      cm_ptr_q             <= cm_ptr_next;
      level_q              <= level_next;
      cap_avail_q          <= level_next != '0;
      // The RAM word at rd_ptr_next is read on this edge; it is valid only
      // if it was written on an earlier edge, i.e. it lies below the
      // current write pointer. The one case in which the RAM reads the
      // address it writes on the same edge is therefore never valid.
      head_valid_q         <= !clear && (wr_ptr_q != rd_ptr_next);
      overflow_q           <= (overflow_q && !capr.clear_flags) || drop;
      pair_second_accept_q <= push.push && push.pair_first && pair_fits && !clear;
      if (drop) begin
        dropped_count_q <= drop_sum[COUNT_W] ? '1 : drop_sum[COUNT_W-1:0];
      end else begin
        dropped_count_q <= dropped_base;
      end
      if (clear) begin
        drop_pending_q <= 1'b0;
      end else if (drop) begin
        drop_pending_q <= 1'b1;
      end else if (accept) begin
        drop_pending_q <= 1'b0;
      end
    end
  end

  elver_ram_1r1w #(
      .DEPTH(CAP_DEPTH),
      .WIDTH(REC_W)
  ) u_ram (
      .clk_i       (clk_i),
      .we_i        (accept),
      .waddr_i     (wr_ptr_q[ADDR_W-1:0]),
      .wdata_i     (write_record),
      .raddr_i     (rd_ptr_next[ADDR_W-1:0]),
      .rdata_o     (ram_rdata),
      .test_mode_i (mtest.test_mode),
      .test_we_i   (mtest.we),
      .test_waddr_i(mtest.waddr),
      .test_wdata_i(mtest.wdata),
      .test_raddr_i(mtest.raddr),
      .test_rdata_o(mtest.rdata)
  );

  // The unwritten RAM is never reset; masking keeps an empty head known.
  assign capr.head_valid    = head_valid_q;
  assign capr.head_record   = head_valid_q ? ram_rdata : '0;
  assign capr.level         = level_q;
  assign capr.overflow      = overflow_q;
  assign capr.dropped_count = dropped_count_q;
  assign capr.pending       = rd_ptr_q != cm_ptr_q;
  assign capr.flush         = clear;
  assign cap_avail_o        = cap_avail_q;

endmodule
