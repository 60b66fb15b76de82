// Drain engine control checker: commits only after an OKAY completion, the
// ring write index and WRITTEN moved only by committed records, and a
// rewind exactly after an ERROR with the transaction's records outstanding
// (drain engine specification, sections 5 and 6). Reads the unit's ports.
module elver_drain_ctrl_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        take,
    input logic        head_valid,
    input logic        flush,
    input logic        commit,
    input logic        rewind,
    input logic        xfer_start,
    input logic        xfer_done,
    input logic        xfer_fail,
    input logic        ring_reset,
    input logic [12:0] ring_size,
    input logic [15:0] wr_idx,
    input logic        wr_wrap,
    input logic [31:0] written,
    input logic [23:0] seq_next
);

  // Records taken since the last start, those of the transaction in
  // progress, whether a FIFO clear voided it, the commits still due after
  // an OKAY completion and the records taken and not committed.
  logic        accepted;
  logic        void_now;
  logic        tx_commit;
  logic        tx_rewind;
  logic [ 3:0] collected_q;
  logic [ 3:0] tx_records_q;
  logic        tx_void_q;
  logic [ 3:0] commits_due_q;
  logic [ 4:0] held_q;
  logic [23:0] first_seq_q;
  logic [23:0] tx_first_seq_q;
  assign accepted  = take && head_valid && !flush;
  assign void_now  = tx_void_q || flush;
  assign tx_commit = xfer_done && !void_now;
  assign tx_rewind = xfer_fail && !void_now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      collected_q    <= '0;
      tx_records_q   <= '0;
      tx_void_q      <= 1'b0;
      commits_due_q  <= '0;
      held_q         <= '0;
      first_seq_q    <= '0;
      tx_first_seq_q <= '0;
    end else begin
      if (xfer_start) begin
        tx_records_q   <= collected_q;
        tx_void_q      <= 1'b0;
        tx_first_seq_q <= first_seq_q;
        collected_q    <= '0;
      end else if (flush) begin
        tx_void_q   <= 1'b1;
        collected_q <= '0;
      end else if (accepted) begin
        collected_q <= collected_q + 1'b1;
      end
      if (accepted && (collected_q == '0)) begin
        first_seq_q <= seq_next;
      end
      if (flush) begin
        commits_due_q <= '0;
      end else if (tx_commit) begin
        commits_due_q <= tx_records_q;
      end else if (commit && (commits_due_q != '0)) begin
        commits_due_q <= commits_due_q - 1'b1;
      end
      if (flush || rewind) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + 5'(accepted) - 5'(commit && (held_q != '0));
      end
    end
  end

  // RING_WR after a completed transaction: advanced by its records, wrapping
  // at the ring's capacity of 8 RING_SIZE records with the wrap bit toggled.
  logic [16:0] ring_cap;
  logic [16:0] wr_sum;
  logic [15:0] wr_next_idx;
  logic        wr_next_wrap;
  assign ring_cap     = {1'b0, ring_size, 3'b000};
  assign wr_sum       = {1'b0, wr_idx} + {13'd0, tx_records_q};
  assign wr_next_idx  = (wr_sum >= ring_cap) ? 16'(wr_sum - ring_cap) : wr_sum[15:0];
  assign wr_next_wrap = (wr_sum >= ring_cap) ? !wr_wrap : wr_wrap;

  // Checks that compare with the previous cycle start one edge after the
  // reset is released.
  logic past_valid_q;
  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !past_valid_q); a_commit_after_okay :
  assert property (commit == (commits_due_q != '0))
  else $error("commit %b with %0d commits due from OKAY completions", commit, commits_due_q);

  a_wr_by_commit :
  assert property ($past(
      ring_reset
  ) ? ((wr_idx == '0) && !wr_wrap && (written == '0)) : $past(
      tx_commit
  ) ? ((wr_idx == $past(
      wr_next_idx
  )) && (wr_wrap == $past(
      wr_next_wrap
  )) && (written == $past(
      written + 32'(tx_records_q)
  ))) : ($stable(
      wr_idx
  ) && $stable(
      wr_wrap
  ) && $stable(
      written
  )))
  else $error("RING_WR or WRITTEN moved other than by the records of an OKAY completion");

  a_rewind_after_error :
  assert property (rewind == $past(tx_rewind))
  else $error("rewind %b not the cycle after an ERROR end of a transaction", rewind);

  a_rewind_records :
  assert property (rewind |-> ((held_q == 5'(tx_records_q)) && (seq_next == tx_first_seq_q)))
  else $error("rewind with %0d records held, the transaction had %0d", held_q, tx_records_q);

  c_drain_commit_burst :
  cover property (commit && (commits_due_q == 4'd8));
  c_drain_rewind :
  cover property (rewind && (held_q != '0));
  c_drain_void_done :
  cover property (xfer_done && void_now);

endmodule
