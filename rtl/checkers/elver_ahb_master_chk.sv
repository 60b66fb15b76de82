// AMBA 2 AHB master protocol checker for the drain engine's master port:
// transfer sequencing, address increments, control held in wait states,
// locked transactions, two-cycle responses and the drain engine
// specification's output rules (section 7). Reads the flat port and the
// start of each transaction (its last beat's address).
module elver_ahb_master_chk (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        xfer_start,
    input logic [31:0] xfer_start_addr,
    input logic [ 4:0] xfer_beats,
    input logic        hbusreq,
    input logic        hlock,
    input logic        hgrant,
    input logic [ 1:0] htrans,
    input logic [ 2:0] hburst,
    input logic [ 2:0] hsize,
    input logic [31:0] haddr,
    input logic        hwrite,
    input logic [31:0] hwdata,
    input logic [ 3:0] hprot,
    input logic        hready,
    input logic [ 1:0] hresp
);

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_BUSY = 2'b01;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;
  localparam logic [2:0] BURST_SINGLE = 3'b000;
  localparam logic [2:0] BURST_INCR = 3'b001;
  localparam logic [2:0] BURST_INCR16 = 3'b111;
  localparam logic [2:0] SIZE_WORD = 3'b010;
  localparam logic [3:0] PROT_DATA_PRIV = 4'b0011;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_ERROR = 2'b01;
  localparam logic [1:0] RESP_RETRY = 2'b10;
  localparam logic [1:0] RESP_SPLIT = 2'b11;
  // A burst never crosses a 64-byte slot, so never a 1 KB boundary.
  localparam int unsigned SLOT_LSB_W = 6;
  localparam int unsigned KB_LSB_W = 10;

  logic active;
  assign active = htrans[1];

  // Address bus ownership: granted at the last edge with HREADY high.
  logic owner_q;
  // One of our data phases is on the bus in this cycle.
  logic data_q;
  // The last address phase of ours that completed, for SEQ checks.
  logic accepted_q;
  logic [31:0] accepted_addr_q;
  logic [2:0] accepted_burst_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= 1'b0;
      data_q <= 1'b0;
      accepted_q <= 1'b0;
      accepted_addr_q <= '0;
      accepted_burst_q <= BURST_SINGLE;
    end else if (hready) begin
      owner_q <= hgrant;
      data_q <= active;
      accepted_q <= active;
      accepted_addr_q <= haddr;
      accepted_burst_q <= hburst;
    end
  end

  // First cycle of a two-cycle response to our data phase, and its end edge.
  logic resp_first;
  logic resp_end_error;
  logic resp_end_not_okay;
  assign resp_first = data_q && !hready && (hresp != RESP_OKAY);
  assign resp_end_error = data_q && hready && (hresp == RESP_ERROR);
  assign resp_end_not_okay = data_q && hready && (hresp != RESP_OKAY);
  logic resp_end_retry;
  assign resp_end_retry = data_q && hready && ((hresp == RESP_RETRY) || (hresp == RESP_SPLIT));

  // Address of our data phase, the beat a RETRY or SPLIT re-sends, and the
  // address of the last beat of the transaction in progress.
  logic [31:0] data_addr_q;
  logic retry_pend_q;
  logic [31:0] retry_addr_q;
  logic [31:0] last_beat_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_addr_q <= '0;
      retry_pend_q <= 1'b0;
      retry_addr_q <= '0;
      last_beat_addr_q <= '0;
    end else begin
      if (hready && active) begin
        data_addr_q <= haddr;
      end
      if (resp_end_retry) begin
        retry_pend_q <= 1'b1;
        retry_addr_q <= data_addr_q;
      end else if (active) begin
        retry_pend_q <= 1'b0;
      end
      if (xfer_start) begin
        last_beat_addr_q <= xfer_start_addr + {25'd0, xfer_beats, 2'b00} - 32'd4;
      end
    end
  end

  // Checks that compare with the previous cycle start one edge after the
  // reset is released, so a reset of any length leaves no false alarm.
  logic past_valid_q;
  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
  end

  default clocking @(posedge clk_i);
  endclocking

  // Off in the first cycle after a reset: properties that compare with the
  // cycle before would see the values from before the reset, and the state
  // after a reset edge is a_reset_values' own check.
  default disable iff (!rst_ni || !past_valid_q);

  // The outputs in the cycle after an edge that sampled reset.
  a_reset_values :
  assert property (disable iff (1'b0) !rst_ni |=> (!hbusreq && !hlock && (htrans == TRANS_IDLE)
      && (hburst == BURST_SINGLE) && (hsize == SIZE_WORD) && (haddr == '0) && hwrite
      && (hwdata == '0) && (hprot == PROT_DATA_PRIV)))
  else $error("AHB outputs not at their reset values after reset");

  a_no_busy :
  assert property (htrans != TRANS_BUSY)
  else $error("HTRANS BUSY driven");

  a_constant_control :
  assert property ((hsize == SIZE_WORD) && hwrite && (hprot == PROT_DATA_PRIV))
  else $error("HSIZE, HWRITE or HPROT not word, write, data privileged");

  a_burst_code :
  assert property (active |-> (hburst inside {BURST_SINGLE, BURST_INCR, BURST_INCR16}))
  else $error("HBURST %b is not SINGLE, INCR or INCR16", hburst);

  a_word_aligned :
  assert property (active |-> (haddr[1:0] == 2'b00))
  else $error("HADDR %h not word aligned", haddr);

  a_owns_bus :
  assert property (active |-> owner_q)
  else $error("address phase driven without the grant at the last HREADY edge");

  // HLOCK and HBUSREQ rise and fall together and cover every address phase.
  a_lock_with_request :
  assert property (hlock == hbusreq)
  else $error("HLOCK differs from HBUSREQ");

  a_locked_transfer :
  assert property (active |-> (hbusreq && hlock))
  else $error("address phase without HBUSREQ and HLOCK");

  a_request_rises_idle :
  assert property ($rose(hbusreq) |-> (htrans == TRANS_IDLE))
  else $error("HBUSREQ rose with an address phase on the bus");

  // They fall only on the edge on which the last address phase completes or
  // on the end edge of an ERROR response.
  a_request_falls :
  assert property ($fell(hbusreq) |-> $past((hready && active) || resp_end_error))
  else $error("HBUSREQ fell while the transaction had address phases left");

  // A burst keeps the bus locked to its last beat, the last word of its
  // 64-byte slot, unless an ERROR ends it.
  a_burst_locked_to_end :
  assert property (($fell(
      hbusreq
  ) && $past(
      hready && active && (hburst != BURST_SINGLE) && !resp_end_error
  )) |-> $past(
      haddr[SLOT_LSB_W-1:2] == '1
  ))
  else $error("HBUSREQ and HLOCK fell before the last beat of a burst");

  // Control held while HREADY is low, unless the first cycle of a two-cycle
  // response cancels the pipelined address phase.
  a_control_held :
  assert property ((active && !hready && !resp_first) |=> ($stable(
      htrans
  ) && $stable(
      haddr
  ) && $stable(
      hburst
  )))
  else $error("address phase changed while HREADY was low");

  a_cancel_on_response :
  assert property (resp_first |=> (htrans == TRANS_IDLE))
  else $error("HTRANS not IDLE in the second cycle of a two-cycle response");

  a_no_address_after_response :
  assert property (resp_end_not_okay |=> (htrans == TRANS_IDLE))
  else $error("address phase driven after a non-OKAY response ended");

  // Nothing of the address phase and HWDATA moves on an edge with HREADY
  // low, but HTRANS going IDLE in the second response cycle.
  a_hold_in_wait :
  assert property ((!hready && !resp_first) |=> ($stable(
      htrans
  ) && $stable(
      haddr
  ) && $stable(
      hburst
  ) && $stable(
      hwdata
  )))
  else $error("HTRANS, HADDR, HBURST or HWDATA changed on an edge with HREADY low");

  a_cancel_holds :
  assert property (resp_first |=> ($stable(haddr) && $stable(hburst) && $stable(hwdata)))
  else $error("HADDR, HBURST or HWDATA changed in the first cycle of a two-cycle response");

  // A RETRY or SPLIT: a new request at once, and the beat re-sent as a
  // NONSEQ at its address.
  a_request_after_retry :
  assert property (resp_end_retry |=> (hbusreq && hlock && (htrans == TRANS_IDLE)))
  else $error("no new request after a RETRY or SPLIT");

  a_retry_resent :
  assert property ((active && retry_pend_q) |-> ((htrans == TRANS_NONSEQ) && (haddr == retry_addr_q)))
  else $error("beat after a RETRY or SPLIT not re-sent as a NONSEQ at %h", retry_addr_q);

  // HLOCK from the cycle before a NONSEQ to the transaction's last address
  // phase, unless an ERROR ends it.
  a_lock_before_nonseq :
  assert property ((htrans == TRANS_NONSEQ) |-> $past(hlock))
  else $error("NONSEQ without HLOCK in the cycle before");

  a_lock_to_last :
  assert property ($fell(
      hlock
  ) |-> $past(
      (hready && active && (haddr == last_beat_addr_q)) || resp_end_error
  ))
  else $error("HLOCK fell before the last address phase of the transaction");

  a_wdata_held :
  assert property ((data_q && !hready) |=> $stable(hwdata))
  else $error("HWDATA changed during a data phase wait state");

  // SEQ continues the previous address phase: same burst, next word.
  a_seq_follows :
  assert property ((htrans == TRANS_SEQ) |-> (accepted_q && (accepted_burst_q != BURST_SINGLE)
      && (hburst == accepted_burst_q) && (haddr == accepted_addr_q + 32'd4)))
  else $error("SEQ at %h does not continue the previous address phase", haddr);

  a_seq_in_slot :
  assert property ((htrans == TRANS_SEQ) |-> (haddr[SLOT_LSB_W-1:0] != '0))
  else $error("burst crosses a 64-byte boundary at %h", haddr);

  a_seq_in_kb :
  assert property ((htrans == TRANS_SEQ) |-> (haddr[KB_LSB_W-1:0] != '0))
  else $error("burst crosses a 1 KB boundary at %h", haddr);

  a_incr16_aligned :
  assert property (((htrans == TRANS_NONSEQ) && (hburst == BURST_INCR16)) |->
      (haddr[SLOT_LSB_W-1:0] == '0))
  else $error("INCR16 burst not 64-byte aligned at %h", haddr);

  a_incr_resumed :
  assert property (((htrans == TRANS_NONSEQ) && (hburst == BURST_INCR)) |->
      (haddr[SLOT_LSB_W-1:0] != '0))
  else $error("INCR burst started on a slot boundary at %h (INCR16 expected)", haddr);

  // Outputs hold their last value while HTRANS is IDLE; HWDATA moves only on
  // the edge that completes an address phase.
  a_idle_holds_address :
  assert property ((htrans == TRANS_IDLE) |-> ($stable(haddr) && $stable(hburst)))
  else $error("HADDR or HBURST changed with HTRANS IDLE");

  a_wdata_moves_on_address :
  assert property ($changed(hwdata) |-> $past(hready && active))
  else $error("HWDATA changed without an address phase completing");

endmodule
