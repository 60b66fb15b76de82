// Formal harness: the drain engine's control unit on the real capture FIFO,
// with the register block and the AHB master free within their rules;
// commit only after an OKAY end, ring write index moved only by committed
// records, and a rewind back to the commit pointer (drain engine
// specification, sections 5 and 6).
module elver_drain_ctrl_fv
  import elver_pkg::*;
  import elver_drain_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    // capture push side, shaped like exec's
    input logic                 push_req,
    input logic                 pair_req,
    input logic [    TAG_W-1:0] push_tag,
    input logic [PAYLOAD_W-1:0] push_payload,
    input logic                 clear_fifo,
    input logic                 clear_flags,
    // register block
    input logic                 en,
    input logic                 owner_req,
    input logic                 flush_req,
    input logic                 err_clr,
    input logic [   IDLE_W-1:0] idle_time,
    input logic                 ring_write,
    input logic [   BASE_W-1:0] new_base,
    input logic [   SIZE_W-1:0] new_size,
    input logic                 rd_write,
    input logic                 new_rd_wrap,
    input logic [    IDX_W-1:0] new_rd_idx,
    input logic                 seq_write,
    input logic [    SEQ_W-1:0] new_seq,
    input logic                 seq_running,
    // AHB master
    input logic                 done_req,
    input logic                 fail_req,
    input logic [   WORD_W-1:0] fail_addr,
    input logic [   BEAT_W-1:0] rd_beat
);

  localparam int unsigned ADDR_W = $clog2(CAP_DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned CAP_LEVEL_W = $clog2(CAP_DEPTH) + 1;
  localparam int unsigned HELD_W = FILL_W + 1;

  // ------------------------------------------------------------ the FIFO
  elver_push_if push_bus ();
  elver_capr_if capr_bus ();
  elver_mtest_if #(
      .AW(CAP_AW),
      .DW(CAP_PHYS_W)
  ) mtest_bus ();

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

  // No memory test here.
  assign mtest_bus.test_mode  = 1'b0;
  assign mtest_bus.we         = 1'b0;
  assign mtest_bus.waddr      = '0;
  assign mtest_bus.wdata      = '0;
  assign mtest_bus.raddr      = '0;

  logic cap_avail;
  elver_cap_fifo u_cap_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push       (push_bus.sink),
      .capr       (capr_bus.fifo),
      .cap_avail_o(cap_avail),
      .mtest      (mtest_bus.ram),
      .mem_test_i (1'b0)
  );

  // --------------------------------------------------- register block
  // The register block's rules (section 3): RING_BASE, RING_SIZE and SEQ
  // are written only while idle (EN 0, not busy), a ring write restarts the
  // ring, and RING_RD moves only forward, never past WR (section 5).
  elver_drain_cfg_if cfg_bus ();
  elver_drain_xfer_if xfer_bus ();

  logic              idle_now;
  logic              ring_reset;
  logic [BASE_W-1:0] base_q;
  logic [SIZE_W-1:0] size_q;
  logic              rd_wrap_q;
  logic [ IDX_W-1:0] rd_idx_q;
  logic [ IDX_W-1:0] ring_cap;
  logic [ LVL_W-1:0] level_now;
  logic [ LVL_W-1:0] level_new_rd;
  logic              rd_ok;

  assign idle_now   = !en && !cfg_bus.busy;
  assign ring_reset = ring_write && idle_now;
  assign ring_cap   = IDX_W'({size_q, 3'b000});

  elver_drain_ring_level u_level_now (
      .wr_wrap_i(cfg_bus.wr_wrap),
      .wr_idx_i (cfg_bus.wr_idx),
      .rd_wrap_i(rd_wrap_q),
      .rd_idx_i (rd_idx_q),
      .cap_i    (ring_cap),
      .level_o  (level_now)
  );
  elver_drain_ring_level u_level_new_rd (
      .wr_wrap_i(cfg_bus.wr_wrap),
      .wr_idx_i (cfg_bus.wr_idx),
      .rd_wrap_i(new_rd_wrap),
      .rd_idx_i (new_rd_idx),
      .cap_i    (ring_cap),
      .level_o  (level_new_rd)
  );

  assign rd_ok = (new_rd_idx < ring_cap) &&
      (((new_rd_wrap == cfg_bus.wr_wrap) && (new_rd_idx <= cfg_bus.wr_idx)) ||
       ((new_rd_wrap != cfg_bus.wr_wrap) && (new_rd_idx >= cfg_bus.wr_idx))) &&
      (level_new_rd <= level_now);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      base_q    <= '0;
      size_q    <= '0;
      rd_wrap_q <= 1'b0;
      rd_idx_q  <= '0;
    end else if (ring_reset) begin
      base_q    <= new_base;
      size_q    <= new_size;
      rd_wrap_q <= 1'b0;
      rd_idx_q  <= '0;
    end else if (rd_write && rd_ok) begin
      rd_wrap_q <= new_rd_wrap;
      rd_idx_q  <= new_rd_idx;
    end
  end

  assign cfg_bus.en         = en;
  assign cfg_bus.owner_req  = owner_req;
  assign cfg_bus.flush_req  = flush_req;
  assign cfg_bus.err_clr    = err_clr;
  assign cfg_bus.idle_time  = idle_time;
  assign cfg_bus.ring_base  = base_q;
  assign cfg_bus.ring_size  = size_q;
  assign cfg_bus.ring_reset = ring_reset;
  assign cfg_bus.rd_wrap    = rd_wrap_q;
  assign cfg_bus.rd_idx     = rd_idx_q;
  assign cfg_bus.seq_load   = seq_write && idle_now;
  assign cfg_bus.seq_value  = new_seq;

  // ------------------------------------------------------- AHB master
  // A transaction is in progress from the edge after its start to the edge
  // of its completion or ERROR; the master reports one or the other, once.
  logic tx_busy_q;
  assign xfer_bus.done      = done_req && tx_busy_q;
  assign xfer_bus.fail      = fail_req && !done_req && tx_busy_q;
  assign xfer_bus.fail_addr = fail_addr;
  assign xfer_bus.rd_beat   = rd_beat;

  // Outputs that no property here reads.
  logic unused_outputs;
  assign unused_outputs = ^{
    capr_bus.overflow,
    capr_bus.dropped_count,
    cap_avail,
    mtest_bus.rdata,
    xfer_bus.start_addr,
    xfer_bus.beats,
    xfer_bus.singles,
    xfer_bus.beat_data,
    cfg_bus.full,
    cfg_bus.error,
    cfg_bus.flush_pend,
    cfg_bus.err_addr,
    cfg_bus.level,
    cfg_bus.ev_error,
    cfg_bus.ev_flush_done
  };

  // ------------------------------------------------ the control unit
  logic take;
  logic commit;
  logic rewind;
  assign capr_bus.take        = take;
  assign capr_bus.commit      = commit;
  assign capr_bus.rewind      = rewind;
  assign capr_bus.clear_fifo  = clear_fifo;
  assign capr_bus.clear_flags = clear_flags;

  elver_drain_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg              (cfg_bus.ctrl),
      .xfer             (xfer_bus.ctrl),
      .cap_head_valid_i (capr_bus.head_valid),
      .cap_head_record_i(capr_bus.head_record),
      .cap_take_o       (take),
      .cap_commit_o     (commit),
      .cap_rewind_o     (rewind),
      .cap_level_i      (capr_bus.level),
      .cap_flush_i      (capr_bus.flush),
      .seq_running_i    (seq_running),
      .drain_owner_i    (1'b1)
  );

  // ---------------------------------------------- ghost bookkeeping
  // Records taken since the last start (accepted takes, section 6), those
  // of the transaction in progress, whether a FIFO clear voided it, and the
  // commits due after an OKAY completion.
  logic              flush;
  logic              accepted;
  logic              tx_void_now;
  logic              tx_commit;
  logic              tx_rewind;
  logic [FILL_W-1:0] coll_q;
  logic [FILL_W-1:0] tx_records_q;
  logic              tx_void_q;
  logic [FILL_W-1:0] commits_due_q;
  logic [ SEQ_W-1:0] first_seq_q;
  logic [ SEQ_W-1:0] tx_first_seq_q;
  assign flush = capr_bus.flush;
  assign accepted = take && capr_bus.head_valid && !flush;
  assign tx_void_now = tx_void_q || flush;
  assign tx_commit = xfer_bus.done && !tx_void_now;
  assign tx_rewind = xfer_bus.fail && !tx_void_now;

  // The cycle before this one.
  logic              past_valid_q;
  logic              prev_ring_reset_q;
  logic              prev_tx_commit_q;
  logic              prev_tx_rewind_q;
  logic [FILL_W-1:0] prev_tx_records_q;
  logic              prev_wr_wrap_q;
  logic [ IDX_W-1:0] prev_wr_idx_q;
  logic [ IDX_W-1:0] prev_ring_cap_q;
  logic [WORD_W-1:0] prev_written_q;
  logic [ SEQ_W-1:0] prev_tx_first_seq_q;
  logic              prev_rewind_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_busy_q           <= 1'b0;
      coll_q              <= '0;
      tx_records_q        <= '0;
      tx_void_q           <= 1'b0;
      commits_due_q       <= '0;
      first_seq_q         <= '0;
      tx_first_seq_q      <= '0;
      past_valid_q        <= 1'b0;
      prev_ring_reset_q   <= 1'b0;
      prev_tx_commit_q    <= 1'b0;
      prev_tx_rewind_q    <= 1'b0;
      prev_tx_records_q   <= '0;
      prev_wr_wrap_q      <= 1'b0;
      prev_wr_idx_q       <= '0;
      prev_ring_cap_q     <= '0;
      prev_written_q      <= '0;
      prev_tx_first_seq_q <= '0;
      prev_rewind_q       <= 1'b0;
    end else begin
      if (xfer_bus.start) begin
        tx_busy_q      <= 1'b1;
        tx_records_q   <= coll_q;
        tx_void_q      <= 1'b0;
        tx_first_seq_q <= first_seq_q;
        coll_q         <= '0;
      end else begin
        if (xfer_bus.done || xfer_bus.fail) begin
          tx_busy_q <= 1'b0;
        end
        if (flush) begin
          tx_void_q <= 1'b1;
          coll_q    <= '0;
        end else if (accepted) begin
          coll_q <= coll_q + 1'b1;
        end
      end
      if (accepted && (coll_q == '0)) begin
        first_seq_q <= cfg_bus.seq_next;
      end
      if (flush) begin
        commits_due_q <= '0;
      end else if (tx_commit) begin
        commits_due_q <= tx_records_q;
      end else if (commit && (commits_due_q != '0)) begin
        commits_due_q <= commits_due_q - 1'b1;
      end
      past_valid_q        <= 1'b1;
      prev_ring_reset_q   <= ring_reset;
      prev_tx_commit_q    <= tx_commit;
      prev_tx_rewind_q    <= tx_rewind;
      prev_tx_records_q   <= tx_records_q;
      prev_wr_wrap_q      <= cfg_bus.wr_wrap;
      prev_wr_idx_q       <= cfg_bus.wr_idx;
      prev_ring_cap_q     <= ring_cap;
      prev_written_q      <= cfg_bus.written;
      prev_tx_first_seq_q <= tx_first_seq_q;
      prev_rewind_q       <= rewind;
    end
  end

  // WR after a completed transaction: advanced by its records, wrapping at
  // the ring's capacity C = 8N with the wrap bit toggled (section 5).
  logic [IDX_W:0] wr_sum;
  logic           wr_passes;
  logic [IDX_W:0] wr_wrapped;
  assign wr_sum = {1'b0, prev_wr_idx_q} + (IDX_W + 1)'(prev_tx_records_q);
  assign wr_passes = wr_sum >= {1'b0, prev_ring_cap_q};
  assign wr_wrapped = wr_sum - {1'b0, prev_ring_cap_q};

  logic [PTR_W-1:0] rd_ptr;
  logic [PTR_W-1:0] cm_ptr;
  assign rd_ptr = u_cap_fifo.rd_ptr_q;
  assign cm_ptr = u_cap_fifo.cm_ptr_q;

  // The solver's first state is arbitrary; the first cycle is a reset cycle.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else if (rst_ni) begin
      // No record committed before its transaction ends OKAY: the commits
      // are exactly the records of an OKAY completion, one a cycle, and
      // none after an ERROR or a FIFO clear.
      a_commit_after_okay : assert (commit == (commits_due_q != '0));
      // RING_WR and WRITTEN move only by the records of an OKAY completion
      // (or restart with the ring).
      if (past_valid_q) begin
        a_wr_by_commit :
        assert (prev_ring_reset_q ? ((cfg_bus.wr_idx == '0) && !cfg_bus.wr_wrap)
            : prev_tx_commit_q ? (wr_passes ? ((cfg_bus.wr_idx == wr_wrapped[IDX_W-1:0])
            && (cfg_bus.wr_wrap != prev_wr_wrap_q)) : ((cfg_bus.wr_idx == wr_sum[IDX_W-1:0])
            && (cfg_bus.wr_wrap == prev_wr_wrap_q))) : ((cfg_bus.wr_idx == prev_wr_idx_q)
            && (cfg_bus.wr_wrap == prev_wr_wrap_q)));
        a_written_by_commit :
        assert (cfg_bus.written == (prev_ring_reset_q ? '0 : prev_tx_commit_q ?
            prev_written_q + WORD_W'(prev_tx_records_q) : prev_written_q));
        // A rewind in the cycle after an ERROR end of a transaction that was
        // not voided; it returns the FIFO's read pointer to the commit
        // pointer and SEQ to the number of the transaction's first record.
        a_rewind_after_error : assert (rewind == prev_tx_rewind_q);
        a_rewind_seq : assert (!rewind || (cfg_bus.seq_next == prev_tx_first_seq_q));
      end
      // The records rewound are exactly the transaction's: nothing was
      // committed since it started.
      a_rewind_records : assert (!rewind || (PTR_W'(rd_ptr - cm_ptr) == PTR_W'(tx_records_q)));
      a_rewind_to_commit : assert (!prev_rewind_q || (rd_ptr == cm_ptr));
      // Invariants that make the proof inductive: the ring write index in
      // the ring, the records held by the engine are the FIFO's taken ones,
      // and the buffer fill is the ghost count.
      a_inv_wr_in_ring :
      assert ((ring_cap == '0) ? ((cfg_bus.wr_idx == '0) && !cfg_bus.wr_wrap)
          : (cfg_bus.wr_idx < ring_cap));
      a_inv_rd_in_ring : assert ((ring_cap == '0) ? (rd_idx_q == '0) : (rd_idx_q < ring_cap));
      a_inv_level : assert (level_now <= LVL_W'(ring_cap));
      a_inv_held : assert (PTR_W'(u_ctrl.held_q) == PTR_W'(rd_ptr - cm_ptr));
      a_inv_fill_fits : assert (level_now + LVL_W'(u_ctrl.fill_q) <= LVL_W'(ring_cap));
      a_inv_fill_in_slot :
      assert ({2'b00, cfg_bus.wr_idx[2:0]} + {1'b0, u_ctrl.fill_q} <= 5'(BUF_RECORDS));
      a_inv_held_count :
      assert (HELD_W'(u_ctrl.held_q) == (tx_busy_q ? (tx_void_q ? '0 : HELD_W'(tx_records_q))
          : (HELD_W'(coll_q) + HELD_W'(commits_due_q) + (rewind ? HELD_W'(tx_records_q) : '0))));
      a_inv_tx_records :
      assert (!tx_busy_q || ((tx_records_q != '0) && (tx_records_q <= FILL_W'(BUF_RECORDS))));
      a_inv_first_seq :
      assert (tx_busy_q ? (u_ctrl.tx_seq_q == tx_first_seq_q)
          : ((coll_q == '0) || (u_ctrl.tx_seq_q == first_seq_q)));
      a_inv_no_take_in_tx : assert (!tx_busy_q || ((coll_q == '0) && !take));
      a_inv_busy : assert (tx_busy_q == (u_ctrl.state_q == 1'b1));
      a_inv_fill : assert (u_ctrl.fill_q == (tx_busy_q ? (tx_void_q ? '0 : tx_records_q) : coll_q));
      a_inv_void : assert (!tx_busy_q || (tx_void_q == u_ctrl.void_q));
      a_inv_commits : assert (!commit || (FILL_W'(u_ctrl.commit_left_q) + 1'b1 == commits_due_q));

      // Reachability of the antecedents, for the cover task.
      c_commit_burst : cover (commit && (commits_due_q == FILL_W'(BUF_RECORDS)));
      c_rewind : cover (rewind && (rd_ptr != cm_ptr));
      c_wr_wraps : cover (past_valid_q && prev_tx_commit_q && wr_passes && (prev_ring_cap_q != '0));
      c_void_done : cover (xfer_bus.done && tx_void_now && (tx_records_q != '0));
      c_flush_in_commits : cover (flush && commit);
    end
  end

endmodule
