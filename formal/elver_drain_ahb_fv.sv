// Formal harness: the drain engine's AHB master against a free slave and
// arbiter (HREADY, HRESP, HGRANT), with transactions started as the control
// unit starts them; the AMBA 2 rules of the drain engine specification,
// section 7, one expression each, history in explicit registers.
module elver_drain_ahb_fv
  import elver_drain_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              hgrant,
    input logic              hready,
    input logic [       1:0] hresp,
    input logic              start_req,
    input logic [WORD_W-1:0] start_addr,
    input logic [FILL_W-1:0] start_fill,
    input logic [WORD_W-1:0] beat_data
);

  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(BUF_RECORDS);
  localparam int unsigned KB_LSB_W = 10;

  logic              hbusreq;
  logic              hlock;
  logic [       1:0] htrans;
  logic [       2:0] hburst;
  logic [       2:0] hsize;
  logic [WORD_W-1:0] haddr;
  logic              hwrite;
  logic [WORD_W-1:0] hwdata;
  logic [       3:0] hprot;

  elver_drain_xfer_if xfer_bus ();

  // A transaction in progress: from the edge after its start to the edge of
  // its completion or ERROR. The control unit starts one only then.
  logic busy_q;
  assign xfer_bus.start      = start_req && !busy_q;
  assign xfer_bus.start_addr = start_addr;
  assign xfer_bus.beats      = {start_fill, 1'b0};
  assign xfer_bus.singles    = start_fill != FULL_FILL;
  assign xfer_bus.beat_data  = beat_data;

  // Outputs that no property here reads.
  logic unused_outputs;
  assign unused_outputs = ^{xfer_bus.rd_beat, xfer_bus.fail_addr};

  elver_drain_ahb u_ahb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .xfer     (xfer_bus.master),
      .hbusreq_o(hbusreq),
      .hlock_o  (hlock),
      .hgrant_i (hgrant),
      .htrans_o (htrans),
      .hburst_o (hburst),
      .hsize_o  (hsize),
      .haddr_o  (haddr),
      .hwrite_o (hwrite),
      .hwdata_o (hwdata),
      .hprot_o  (hprot),
      .hready_i (hready),
      .hresp_i  (hresp)
  );

  logic active;
  assign active = htrans[1];

  // Our data phase is on the bus: an address phase of ours completed on the
  // last edge with HREADY high.
  logic data_q;
  logic [WORD_W-1:0] data_addr_q;
  logic resp_first;
  logic end_not_okay;
  logic end_retry;
  logic end_error;
  assign resp_first   = data_q && !hready && (hresp != HRESP_OKAY);
  assign end_not_okay = data_q && hready && (hresp != HRESP_OKAY);
  assign end_retry    = end_not_okay && (hresp != HRESP_ERROR);
  assign end_error    = end_not_okay && (hresp == HRESP_ERROR);

  // The last address phase that completed (its transfer, address, burst).
  logic last_active_q;
  logic [WORD_W-1:0] last_addr_q;
  logic [2:0] last_burst_q;
  // The cycle before this one.
  logic past_valid_q;
  logic prev_hready_q;
  logic prev_resp_first_q;
  logic [1:0] prev_hresp_q;
  logic prev_end_not_okay_q;
  logic prev_end_retry_q;
  logic prev_end_error_q;
  logic prev_addr_done_q;
  logic prev_hlock_q;
  logic [1:0] prev_htrans_q;
  logic [WORD_W-1:0] prev_haddr_q;
  logic [2:0] prev_hburst_q;
  logic [WORD_W-1:0] prev_hwdata_q;
  // Address of the last beat of the transaction in progress.
  logic [WORD_W-1:0] tx_last_addr_q;
  // A RETRY or SPLIT ended: the next address phase re-sends its beat.
  logic retry_pend_q;
  logic [WORD_W-1:0] retry_addr_q;
  // HGRANT at the last edge with HREADY high: the address bus is ours.
  logic owner_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q              <= 1'b0;
      data_q              <= 1'b0;
      data_addr_q         <= '0;
      last_active_q       <= 1'b0;
      last_addr_q         <= '0;
      last_burst_q        <= HBURST_SINGLE;
      past_valid_q        <= 1'b0;
      prev_hready_q       <= 1'b1;
      prev_resp_first_q   <= 1'b0;
      prev_hresp_q        <= HRESP_OKAY;
      prev_end_not_okay_q <= 1'b0;
      prev_end_retry_q    <= 1'b0;
      prev_end_error_q    <= 1'b0;
      prev_addr_done_q    <= 1'b0;
      prev_hlock_q        <= 1'b0;
      prev_htrans_q       <= HTRANS_IDLE;
      prev_haddr_q        <= '0;
      prev_hburst_q       <= HBURST_SINGLE;
      prev_hwdata_q       <= '0;
      tx_last_addr_q      <= '0;
      retry_pend_q        <= 1'b0;
      retry_addr_q        <= '0;
      owner_q             <= 1'b0;
    end else begin
      if (xfer_bus.start) begin
        busy_q <= 1'b1;
        tx_last_addr_q <= start_addr + {WORD_W'(start_fill), 3'b000} - WORD_W'(4);
      end else if (xfer_bus.done || xfer_bus.fail) begin
        busy_q <= 1'b0;
      end
      if (hready) begin
        owner_q       <= hgrant;
        data_q        <= active;
        data_addr_q   <= haddr;
        last_active_q <= active;
        last_addr_q   <= haddr;
        last_burst_q  <= hburst;
      end
      past_valid_q        <= 1'b1;
      prev_hready_q       <= hready;
      prev_resp_first_q   <= resp_first;
      prev_hresp_q        <= hresp;
      prev_end_not_okay_q <= end_not_okay;
      prev_end_retry_q    <= end_retry;
      prev_end_error_q    <= end_error;
      prev_addr_done_q    <= hready && active;
      prev_hlock_q        <= hlock;
      prev_htrans_q       <= htrans;
      prev_haddr_q        <= haddr;
      prev_hburst_q       <= hburst;
      prev_hwdata_q       <= hwdata;
      if (end_retry) begin
        retry_pend_q <= 1'b1;
        retry_addr_q <= data_addr_q;
      end else if (active) begin
        retry_pend_q <= 1'b0;
      end
    end
  end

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
    end else begin
      // The control unit's transactions (drain engine specification,
      // section 6): whole records of 8 bytes, 1 to 8 of them, a burst of 8
      // on a 64-byte slot, singles never past the end of their slot.
      assume (!xfer_bus.start || (start_addr[2:0] == 3'b000));
      assume (!xfer_bus.start || ((start_fill != '0) && (start_fill <= FULL_FILL)));
      assume (!xfer_bus.start || ({1'b0, start_addr[SLOT_SHIFT-1:3]} + start_fill <= FULL_FILL));
      // The slave's two-cycle response (AMBA 2 AHB): a non-OKAY response
      // ends only after a first cycle with HREADY low, and that first cycle
      // is followed by its second with HREADY high.
      assume (!end_not_okay || (prev_resp_first_q && (hresp == prev_hresp_q)));
      assume (!prev_resp_first_q || !data_q || (hready && (hresp == prev_hresp_q)));

      // Address phase signals and HWDATA move only on an edge with HREADY
      // high, except that the first response cycle cancels the address
      // phase.
      if (past_valid_q && rst_ni) begin
        a_hold_in_wait :
        assert (prev_hready_q || prev_resp_first_q || ((htrans == prev_htrans_q)
            && (haddr == prev_haddr_q) && (hburst == prev_hburst_q) && (hwdata == prev_hwdata_q)));
        a_cancel_in_second_cycle :
        assert (!prev_resp_first_q || ((htrans == HTRANS_IDLE) && (haddr == prev_haddr_q)
            && (hburst == prev_hburst_q) && (hwdata == prev_hwdata_q)));
        a_idle_after_response : assert (!prev_end_not_okay_q || (htrans == HTRANS_IDLE));
        // HLOCK (and HBUSREQ) from the cycle before a NONSEQ, over every
        // address phase, falling only after the transaction's last address
        // phase or an ERROR.
        a_lock_before_nonseq : assert ((htrans != HTRANS_NONSEQ) || prev_hlock_q);
        a_lock_to_last :
        assert (!prev_hlock_q || hlock || prev_end_error_q
            || (prev_addr_done_q && (prev_haddr_q == tx_last_addr_q)));
        // After a RETRY or SPLIT: a new request, and the beat re-sent as a
        // NONSEQ.
        a_request_after_retry :
        assert (!prev_end_retry_q || (hbusreq && hlock && (htrans == HTRANS_IDLE)));
      end
      if (rst_ni) begin
        a_locked_address : assert (!active || (hlock && hbusreq));
        a_lock_with_request : assert (hlock == hbusreq);
        a_retry_resent :
        assert (!(active && retry_pend_q) || ((htrans == HTRANS_NONSEQ) && (haddr == retry_addr_q)));
        // SEQ continues the last completed address phase of the same burst
        // at address + 4, and a burst stays inside its 64-byte slot, so
        // never crosses a 1 KB boundary.
        a_seq_follows :
        assert ((htrans != HTRANS_SEQ) || (last_active_q && (last_burst_q != HBURST_SINGLE)
            && (hburst == last_burst_q) && (haddr == last_addr_q + WORD_W'(4))));
        a_seq_in_kb : assert ((htrans != HTRANS_SEQ) || (haddr[KB_LSB_W-1:0] != '0));
        a_seq_in_slot : assert ((htrans != HTRANS_SEQ) || (haddr[SLOT_SHIFT-1:0] != '0));
        a_incr16_aligned :
        assert (!((htrans == HTRANS_NONSEQ) && (hburst == HBURST_INCR16))
            || (haddr[SLOT_SHIFT-1:0] == '0));
        a_no_busy : assert (htrans != 2'b01);
        a_owns_bus : assert (!active || owner_q);
        // Invariants of the master's own bookkeeping, which make the proof
        // inductive.
        a_inv_busy : assert (busy_q == (u_ahb.state_q != 2'd0));
        a_inv_data : assert (data_q == u_ahb.data_valid_q);
        a_inv_data_addr : assert (!data_q || (u_ahb.data_addr_q == data_addr_q));
        a_inv_addr :
        assert (!active || (haddr == {
          u_ahb.base_addr_q[WORD_W-1:SLOT_SHIFT],
          u_ahb.base_addr_q[SLOT_SHIFT-1:2] + u_ahb.addr_beat_q,
          2'b00
        }));
        a_inv_last_addr :
        assert (!busy_q || (tx_last_addr_q == {
          u_ahb.base_addr_q[WORD_W-1:SLOT_SHIFT],
          u_ahb.base_addr_q[SLOT_SHIFT-1:2] + u_ahb.last_beat_q,
          2'b00
        }));
        a_inv_idle :
        assert ((u_ahb.state_q != 2'd0) || ((htrans == HTRANS_IDLE) && !data_q && !hbusreq));
        a_inv_arb : assert ((u_ahb.state_q != 2'd1) || ((htrans == HTRANS_IDLE) && hbusreq));
        a_inv_ctrl :
        assert ((u_ahb.state_q != 2'd2) || (hbusreq && (active || (prev_resp_first_q && data_q))));
        a_inv_data_state :
        assert ((u_ahb.state_q != 2'd3) || (data_q && !hbusreq && (htrans == HTRANS_IDLE)
            && (u_ahb.data_beat_q == u_ahb.last_beat_q)));
        a_inv_data_beat : assert (!data_q || (u_ahb.data_beat_q <= u_ahb.last_beat_q));
        a_inv_data_beat_addr :
        assert (!data_q || (data_addr_q == {
          u_ahb.base_addr_q[WORD_W-1:SLOT_SHIFT],
          u_ahb.base_addr_q[SLOT_SHIFT-1:2] + u_ahb.data_beat_q,
          2'b00
        }));
        a_inv_last_is_data : assert (!data_q || (last_active_q && (last_addr_q == data_addr_q)));
        a_inv_seq : assert ((htrans != HTRANS_SEQ) || (data_q && (last_burst_q == hburst)));
        a_inv_pipeline :
        assert (!(active && data_q) || ({1'b0, u_ahb.data_beat_q} + 5'd1 == {1'b0, u_ahb.addr_beat_q}));
        a_inv_burst_code :
        assert (!active || (u_ahb.singles_q ? ((hburst == HBURST_SINGLE) && (htrans == HTRANS_NONSEQ))
            : (hburst != HBURST_SINGLE)));
        a_inv_retry :
        assert (!retry_pend_q || active || ((u_ahb.state_q == 2'd1) && !data_q && (retry_addr_q == {
          u_ahb.base_addr_q[WORD_W-1:SLOT_SHIFT],
          u_ahb.base_addr_q[SLOT_SHIFT-1:2] + u_ahb.next_beat_q,
          2'b00
        })));
        a_inv_next_beat :
        assert ((u_ahb.state_q != 2'd1) || ((u_ahb.next_beat_q <= u_ahb.last_beat_q)
            && (!data_q || ({1'b0, u_ahb.data_beat_q} + 5'd1 == {1'b0, u_ahb.next_beat_q}))));
        a_inv_beat_order : assert (!active || (u_ahb.addr_beat_q <= u_ahb.last_beat_q));
        a_inv_slot :
        assert (!busy_q || ({1'b0, u_ahb.base_addr_q[SLOT_SHIFT-1:2]} + {1'b0, u_ahb.last_beat_q}
            < 5'd16));
        a_inv_record_base : assert (!busy_q || (u_ahb.base_addr_q[2:0] == 3'b000));
        a_inv_burst_base :
        assert (!busy_q || u_ahb.singles_q || ((u_ahb.base_addr_q[SLOT_SHIFT-1:0] == '0)
            && (u_ahb.last_beat_q == 4'd15)));

        // Reachability of the antecedents, for the cover task.
        c_retry_first : cover (resp_first && (hresp == HRESP_RETRY));
        c_split_first : cover (resp_first && (hresp == HRESP_SPLIT));
        c_error_end : cover (end_error);
        c_retry_resent : cover (active && retry_pend_q);
        c_seq_wait : cover ((htrans == HTRANS_SEQ) && !hready);
        c_resumed_incr : cover ((htrans == HTRANS_NONSEQ) && (hburst == HBURST_INCR));
        c_burst_done : cover (xfer_bus.done && !u_ahb.singles_q);
        c_singles_done : cover (xfer_bus.done && u_ahb.singles_q && (u_ahb.last_beat_q > 4'd1));
        c_lock_falls_last : cover (past_valid_q && prev_hlock_q && !hlock && !prev_end_error_q);
      end
    end
  end

endmodule
