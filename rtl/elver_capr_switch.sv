// Capture read owner switch: gives the FIFO's read side to the host streamer
// or to a drain engine. Ownership moves only while no record is taken and
// uncommitted, so a speculative read never straddles two owners.
module elver_capr_switch (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Requested owner, a register of the drain engine (0 host, 1 drain).
    input  logic                drain_req_i,
    // Owner now (0 host, 1 drain).
    output logic                drain_owner_o,
           elver_capr_if.reader fifo,
           elver_capr_if.fifo   host,
           elver_capr_if.fifo   drain
);

  localparam logic OWNER_HOST = 1'b0;
  localparam logic OWNER_DRAIN = 1'b1;

  logic owner_q;
  logic owner_take;
  logic switch_ok;

  // The owner's take in this cycle makes a record pending after the edge,
  // so the switch waits for a cycle with neither a pending record nor a take.
  assign owner_take = (owner_q == OWNER_DRAIN) ? drain.take : host.take;
  assign switch_ok  = !fifo.pending && !owner_take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= OWNER_HOST;
    end else if (switch_ok) begin
      owner_q <= drain_req_i;
    end
  end

  assign drain_owner_o = owner_q;

  // Read-side handshakes come from the owner only; the clears are host
  // commands and pass whoever owns the FIFO.
  assign fifo.take = owner_take;
  assign fifo.commit = (owner_q == OWNER_DRAIN) ? drain.commit : host.commit;
  assign fifo.rewind = (owner_q == OWNER_DRAIN) ? drain.rewind : host.rewind;
  assign fifo.clear_fifo = host.clear_fifo;
  assign fifo.clear_flags = host.clear_flags;

  // The reader that does not own the FIFO sees it empty: host streaming then
  // sends all-zero records.
  assign host.head_valid = (owner_q == OWNER_HOST) && fifo.head_valid;
  assign host.head_record = (owner_q == OWNER_HOST) ? fifo.head_record : '0;
  assign host.pending = (owner_q == OWNER_HOST) && fifo.pending;
  assign drain.head_valid = (owner_q == OWNER_DRAIN) && fifo.head_valid;
  assign drain.head_record = (owner_q == OWNER_DRAIN) ? fifo.head_record : '0;
  assign drain.pending = (owner_q == OWNER_DRAIN) && fifo.pending;

  // Occupancy, overflow and the clear are the same for both readers.
  assign host.level = fifo.level;
  assign host.overflow = fifo.overflow;
  assign host.dropped_count = fifo.dropped_count;
  assign host.flush = fifo.flush;
  assign drain.level = fifo.level;
  assign drain.overflow = fifo.overflow;
  assign drain.dropped_count = fifo.dropped_count;
  assign drain.flush = fifo.flush;

endmodule
