// Drain engine control: takes capture records speculatively into the burst
// buffer with their sequence numbers, decides bursts and remainder singles,
// keeps the ring write index, commits on completion and rewinds on ERROR.
module elver_drain_ctrl
  import elver_pkg::*;
  import elver_drain_pkg::*;
#(
    localparam int unsigned CAP_LEVEL_W = $clog2(CAP_DEPTH) + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
           elver_drain_cfg_if.ctrl                    cfg,
           elver_drain_xfer_if.ctrl                   xfer,
    // capture FIFO read port (drain side of the owner switch)
    input  logic                                      cap_head_valid_i,
    input  logic                    [      REC_W-1:0] cap_head_record_i,
    output logic                                      cap_take_o,
    output logic                                      cap_commit_o,
    output logic                                      cap_rewind_o,
    input  logic                    [CAP_LEVEL_W-1:0] cap_level_i,
    input  logic                                      cap_flush_i,
    input  logic                                      seq_running_i,
    input  logic                                      drain_owner_i
);

  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(BUF_RECORDS);
  localparam logic [IDLE_W-1:0] IDLE_MAX = '1;
  localparam int unsigned HELD_W = FILL_W + 1;
  // A record is two 32-bit words: 8 bytes.
  localparam int unsigned RECORD_BYTE_SHIFT = 3;

  typedef enum logic {
    C_COLLECT,
    C_XFER
  } ctrl_state_e;

  ctrl_state_e               state_q;
  logic        [ FILL_W-1:0] fill_q;
  logic                      take_q;
  logic        [  SEQ_W-1:0] seq_q;
  logic        [  SEQ_W-1:0] tx_seq_q;
  logic        [ IDLE_W-1:0] idle_q;
  logic        [ HELD_W-1:0] held_q;
  logic                      commit_q;
  logic        [ FILL_W-1:0] commit_left_q;
  logic                      rewind_q;
  logic                      void_q;
  logic        [  IDX_W-1:0] wr_idx_q;
  logic                      wr_wrap_q;
  logic        [ WORD_W-1:0] written_q;
  logic                      error_q;
  logic        [ WORD_W-1:0] err_addr_q;
  logic                      flush_pend_q;
  logic                      running_q;
  logic                      beat_word_q;

  logic        [  IDX_W-1:0] ring_cap;
  logic        [  LVL_W-1:0] ring_used;
  logic        [  LVL_W-1:0] ring_free;
  logic        [ FILL_W-1:0] room;
  logic        [ FILL_W-1:0] limit;
  logic                      take_allowed;
  logic                      collecting;
  logic                      accepted;
  logic                      untaken_zero;
  logic                      idle_expired;
  logic                      start;
  logic                      start_ready;
  logic                      take_next;
  logic                      seq_stop;
  logic                      tx_void;
  logic                      tx_commit;
  logic                      flush_done;
  logic        [  IDX_W-1:0] wr_sum;
  logic        [ENTRY_W-1:0] buf_wdata;
  logic        [ENTRY_W-1:0] buf_rdata;
  logic        [ENTRY_W-1:0] buf_test_rdata;

  // Ring arithmetic: capacity 8N records, level, free records, and the
  // records left to the next 64-byte boundary.
  assign ring_cap = IDX_W'({cfg.ring_size, BUF_AW'(0)});

  elver_drain_ring_level u_ring_used (
      .wr_wrap_i(wr_wrap_q),
      .wr_idx_i (wr_idx_q),
      .rd_wrap_i(cfg.rd_wrap),
      .rd_idx_i (cfg.rd_idx),
      .cap_i    (ring_cap),
      .level_o  (ring_used)
  );

  assign ring_free = {1'b0, ring_cap} - ring_used;
  assign room = FULL_FILL - FILL_W'(wr_idx_q[BUF_AW-1:0]);
  assign limit = (ring_free < LVL_W'(room)) ? FILL_W'(ring_free) : room;

  assign take_allowed = cfg.en && cfg.owner_req && drain_owner_i;
  assign collecting = take_allowed && !error_q && (state_q == C_COLLECT);
  // A take lands on a cycle decided one edge earlier; it counts only if the
  // head is still ours and no FIFO clear removes it.
  assign accepted = take_q && cap_head_valid_i && !cap_flush_i;
  // Records in the FIFO that are not taken, including one pushed in the
  // previous cycle that is not yet at the head.
  assign untaken_zero = cap_level_i <= CAP_LEVEL_W'(held_q);
  assign idle_expired = (fill_q != '0) && (idle_q >= cfg.idle_time);

  assign start_ready  = (state_q == C_COLLECT) && !take_q && !commit_q && !rewind_q &&
                        !error_q && (fill_q != '0) && !cap_flush_i;
  assign start = start_ready && ((fill_q >= limit) || idle_expired ||
                                 (flush_pend_q && untaken_zero) || !take_allowed);
  assign take_next = collecting && cap_head_valid_i && !take_q && !cap_flush_i &&
                     (fill_q < limit) && !start;

  assign seq_stop = running_q && !seq_running_i;
  assign tx_void = void_q || cap_flush_i;
  assign tx_commit = xfer.done && !tx_void;
  // EN = 0 cancels a pending flush without FLUSH_DONE, even in the cycle
  // that would complete it.
  assign flush_done = flush_pend_q && cfg.en && (state_q == C_COLLECT) && (fill_q == '0) && !take_q &&
                      !commit_q && !rewind_q && untaken_zero && drain_owner_i;
  // A transaction never passes the end of the ring, so the sum fits.
  assign wr_sum = wr_idx_q + IDX_W'(fill_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= C_COLLECT;
      fill_q        <= '0;
      take_q        <= 1'b0;
      seq_q         <= '0;
      tx_seq_q      <= '0;
      idle_q        <= '0;
      held_q        <= '0;
      commit_q      <= 1'b0;
      commit_left_q <= '0;
      rewind_q      <= 1'b0;
      void_q        <= 1'b0;
      wr_idx_q      <= '0;
      wr_wrap_q     <= 1'b0;
      written_q     <= '0;
      error_q       <= 1'b0;
      err_addr_q    <= '0;
      flush_pend_q  <= 1'b0;
      running_q     <= 1'b0;
      beat_word_q   <= 1'b0;
    end else begin
      take_q      <= take_next;
      running_q   <= seq_running_i;
      beat_word_q <= xfer.rd_beat[0];
      rewind_q    <= 1'b0;

      // Idle time: cycles since the last accepted take with records held.
      if (accepted || (fill_q == '0)) begin
        idle_q <= '0;
      end else if (idle_q != IDLE_MAX) begin
        idle_q <= idle_q + 1'b1;
      end

      if (accepted) begin
        seq_q <= seq_q + 1'b1;
        if (fill_q == '0) begin
          tx_seq_q <= seq_q;
        end
      end else if (cfg.seq_load) begin
        seq_q <= cfg.seq_value;
      end

      // Commit pulses, one record per cycle after a completed transaction.
      if (commit_q) begin
        if (commit_left_q != '0) begin
          commit_left_q <= commit_left_q - 1'b1;
        end else begin
          commit_q <= 1'b0;
        end
      end

      unique case (state_q)
        C_COLLECT: begin
          if (accepted) begin
            fill_q <= fill_q + 1'b1;
          end
          if (start) begin
            state_q <= C_XFER;
            void_q  <= 1'b0;
          end
        end
        default: begin
          if (cap_flush_i) begin
            void_q <= 1'b1;
          end
          if (xfer.done) begin
            state_q <= C_COLLECT;
            fill_q  <= '0;
            if (tx_commit) begin
              commit_q      <= 1'b1;
              commit_left_q <= fill_q - 1'b1;
              written_q     <= written_q + WORD_W'(fill_q);
              if (wr_sum == ring_cap) begin
                wr_idx_q  <= '0;
                wr_wrap_q <= !wr_wrap_q;
              end else begin
                wr_idx_q <= wr_sum;
              end
            end
          end else if (xfer.fail) begin
            state_q    <= C_COLLECT;
            fill_q     <= '0;
            error_q    <= 1'b1;
            err_addr_q <= xfer.fail_addr;
            if (!tx_void) begin
              rewind_q <= 1'b1;
              seq_q    <= tx_seq_q;
            end
          end
        end
      endcase

      // Records held: taken and not committed, gone with a rewind.
      if (rewind_q) begin
        held_q <= '0;
      end else begin
        held_q <= held_q + HELD_W'(accepted) - HELD_W'(commit_q);
      end

      // An ERROR ending in the cycle of an ERR_CLR write leaves the flag set:
      // the event wins over the clear, as for every sticky flag.
      if (cfg.err_clr && !xfer.fail) begin
        error_q <= 1'b0;
      end

      // A flush written together with EN = 1 is taken although EN is still
      // 0 in the access cycle; a sequencer stop counts only while enabled.
      if (xfer.fail || flush_done) begin
        flush_pend_q <= 1'b0;
      end else if (cfg.flush_req || (seq_stop && cfg.en)) begin
        flush_pend_q <= 1'b1;
      end else if (!cfg.en) begin
        flush_pend_q <= 1'b0;
      end

      if (cfg.ring_reset) begin
        wr_idx_q  <= '0;
        wr_wrap_q <= 1'b0;
        written_q <= '0;
      end

      // A FIFO clear: every taken record is gone, nothing of it is
      // committed, and a transaction in flight becomes void.
      if (cap_flush_i) begin
        held_q        <= '0;
        commit_q      <= 1'b0;
        commit_left_q <= '0;
        fill_q        <= '0;
      end
    end
  end

  // Burst buffer entry: word 0 tag, flags and sequence number; word 1 the
  // payload.
  assign buf_wdata = {cap_head_record_i[REC_W-1:WORD_W], seq_q, cap_head_record_i[WORD_W-1:0]};

  elver_ram_1r1w #(
      .DEPTH(BUF_RECORDS),
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (accepted),
      .waddr_i(fill_q[BUF_AW-1:0]),
      .wdata_i(buf_wdata),
      .raddr_i(xfer.rd_beat[BEAT_W-1:1]),
      .rdata_o(buf_rdata),
      // The burst buffer is a flop array that no memory test reaches.
      .test_mode_i(1'b0),
      .test_we_i(1'b0),
      .test_waddr_i('0),
      .test_wdata_i('0),
      .test_raddr_i('0),
      .test_rdata_o(buf_test_rdata)
  );

  assign xfer.start = start;
  // Byte address of record wr_idx of the ring.
  assign xfer.start_addr = {cfg.ring_base, {SLOT_SHIFT{1'b0}}} +
                           WORD_W'({wr_idx_q, RECORD_BYTE_SHIFT'(0)});
  assign xfer.beats = {fill_q, 1'b0};
  assign xfer.singles = fill_q != FULL_FILL;
  assign xfer.beat_data = beat_word_q ? buf_rdata[WORD_W-1:0] : buf_rdata[ENTRY_W-1:WORD_W];

  assign cap_take_o = take_q;
  assign cap_commit_o = commit_q;
  assign cap_rewind_o = rewind_q;

  assign cfg.busy = (state_q == C_XFER) || (fill_q != '0) || take_q || commit_q || rewind_q;
  assign cfg.full = ring_free == '0;
  assign cfg.error = error_q;
  assign cfg.flush_pend = flush_pend_q;
  assign cfg.err_addr = err_addr_q;
  assign cfg.seq_next = seq_q;
  assign cfg.written = written_q;
  assign cfg.wr_wrap = wr_wrap_q;
  assign cfg.wr_idx = wr_idx_q;
  assign cfg.level = ring_used;
  assign cfg.ev_error = xfer.fail;
  assign cfg.ev_flush_done = flush_done;

endmodule
