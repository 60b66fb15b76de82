// Drain engine AHB master: locked INCR16 bursts or SINGLE writes of one
// transaction, with re-arbitration after RETRY, SPLIT and grant loss and a
// stop on ERROR. Follows the arbitration / control / data sequence of the
// LPP LFR DMA burst FSM. Every bus output is a flop.
module elver_drain_ahb
  import elver_drain_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
           elver_drain_xfer_if.master        xfer,
    output logic                             hbusreq_o,
    output logic                             hlock_o,
    input  logic                             hgrant_i,
    output logic                      [ 1:0] htrans_o,
    output logic                      [ 2:0] hburst_o,
    output logic                      [ 2:0] hsize_o,
    output logic                      [31:0] haddr_o,
    output logic                             hwrite_o,
    output logic                      [31:0] hwdata_o,
    output logic                      [ 3:0] hprot_o,
    input  logic                             hready_i,
    input  logic                      [ 1:0] hresp_i
);

  typedef enum logic [1:0] {
    B_IDLE,
    B_ARB,
    B_CTRL,
    B_DATA
  } bus_state_e;

  bus_state_e              state_q;
  bus_state_e              state_d;
  logic       [       1:0] htrans_q;
  logic       [       1:0] htrans_d;
  logic       [       2:0] hburst_q;
  logic       [       2:0] hburst_d;
  logic       [WORD_W-1:0] haddr_q;
  logic       [WORD_W-1:0] haddr_d;
  logic       [WORD_W-1:0] hwdata_q;
  logic       [WORD_W-1:0] hwdata_d;
  logic                    hbusreq_q;
  logic                    hbusreq_d;
  logic                    hlock_q;
  logic                    hlock_d;
  logic       [WORD_W-1:0] base_addr_q;
  logic       [WORD_W-1:0] base_addr_d;
  logic       [BEAT_W-1:0] last_beat_q;
  logic       [BEAT_W-1:0] last_beat_d;
  logic                    singles_q;
  logic                    singles_d;
  // Beat of the address phase on the bus, and the beat to issue after ARB.
  logic       [BEAT_W-1:0] addr_beat_q;
  logic       [BEAT_W-1:0] addr_beat_d;
  logic       [BEAT_W-1:0] next_beat_q;
  logic       [BEAT_W-1:0] next_beat_d;
  // Our data phase in flight: its beat and address.
  logic                    data_valid_q;
  logic                    data_valid_d;
  logic       [BEAT_W-1:0] data_beat_q;
  logic       [BEAT_W-1:0] data_beat_d;
  logic       [WORD_W-1:0] data_addr_q;
  logic       [WORD_W-1:0] data_addr_d;

  logic                    addr_active;
  logic                    addr_done;
  logic                    data_end;
  logic                    resp_first;
  logic                    end_retry;
  logic                    end_error;
  logic                    end_okay;
  logic                    addr_last;

  // Beat k of a transaction is at base + 4k; a transaction never leaves its
  // 64-byte slot, so only the word offset inside the slot is added.
  function automatic logic [WORD_W-1:0] beat_addr(input logic [WORD_W-1:2] base,
                                                  input logic [BEAT_W-1:0] beat);
    logic [BEAT_W-1:0] word;
    word = base[SLOT_SHIFT-1:2] + beat;
    beat_addr = {base[WORD_W-1:SLOT_SHIFT], word, 2'b00};
  endfunction

  assign addr_active = htrans_q[1];
  assign addr_done   = hready_i && addr_active;
  assign data_end    = hready_i && data_valid_q;
  // First cycle of a two-cycle ERROR, RETRY or SPLIT response.
  assign resp_first  = !hready_i && data_valid_q && (hresp_i != HRESP_OKAY);
  assign end_retry   = data_end && ((hresp_i == HRESP_RETRY) || (hresp_i == HRESP_SPLIT));
  assign end_error   = data_end && (hresp_i == HRESP_ERROR);
  assign end_okay    = data_end && (hresp_i == HRESP_OKAY);
  assign addr_last   = addr_beat_q == last_beat_q;

  always_comb begin
    state_d      = state_q;
    htrans_d     = htrans_q;
    hburst_d     = hburst_q;
    haddr_d      = haddr_q;
    hwdata_d     = hwdata_q;
    hbusreq_d    = hbusreq_q;
    hlock_d      = hlock_q;
    base_addr_d  = base_addr_q;
    last_beat_d  = last_beat_q;
    singles_d    = singles_q;
    addr_beat_d  = addr_beat_q;
    next_beat_d  = next_beat_q;
    data_valid_d = data_valid_q;
    data_beat_d  = data_beat_q;
    data_addr_d  = data_addr_q;

    // An address phase completing on this edge becomes our data phase; its
    // word goes out on HWDATA for the whole data phase.
    if (hready_i) begin
      data_valid_d = addr_done;
      if (addr_done) begin
        data_beat_d = addr_beat_q;
        data_addr_d = haddr_q;
        hwdata_d    = xfer.beat_data;
      end
    end

    unique case (state_q)
      B_IDLE: begin
        if (xfer.start) begin
          state_d     = B_ARB;
          hbusreq_d   = 1'b1;
          hlock_d     = 1'b1;
          base_addr_d = xfer.start_addr;
          last_beat_d = BEAT_W'(xfer.beats - 1'b1);
          singles_d   = xfer.singles;
          next_beat_d = '0;
        end
      end
      default: begin
        if (resp_first) begin
          // The pipelined address phase is cancelled in the second cycle.
          htrans_d = HTRANS_IDLE;
        end else if (end_retry) begin
          // Re-send from the retried beat; an address phase that completed
          // on this edge (a one-cycle response) is not tracked.
          state_d      = B_ARB;
          htrans_d     = HTRANS_IDLE;
          hbusreq_d    = 1'b1;
          hlock_d      = 1'b1;
          next_beat_d  = data_beat_q;
          data_valid_d = 1'b0;
        end else if (end_error) begin
          state_d      = B_IDLE;
          htrans_d     = HTRANS_IDLE;
          hbusreq_d    = 1'b0;
          hlock_d      = 1'b0;
          data_valid_d = 1'b0;
        end else if (hready_i) begin
          unique case (state_q)
            B_ARB: begin
              if (hgrant_i) begin
                state_d     = B_CTRL;
                htrans_d    = HTRANS_NONSEQ;
                haddr_d     = beat_addr(base_addr_q[WORD_W-1:2], next_beat_q);
                addr_beat_d = next_beat_q;
                if (singles_q) begin
                  hburst_d = HBURST_SINGLE;
                end else if (next_beat_q == '0) begin
                  hburst_d = HBURST_INCR16;
                end else begin
                  hburst_d = HBURST_INCR;
                end
              end
            end
            B_CTRL: begin
              if (!addr_active) begin
                // Cancelled address phase without the failing response
                // that should follow it: issue that beat again.
                state_d     = B_ARB;
                next_beat_d = addr_beat_q;
              end else if (addr_last) begin
                state_d   = B_DATA;
                htrans_d  = HTRANS_IDLE;
                hbusreq_d = 1'b0;
                hlock_d   = 1'b0;
              end else if (hgrant_i) begin
                htrans_d    = singles_q ? HTRANS_NONSEQ : HTRANS_SEQ;
                haddr_d     = beat_addr(base_addr_q[WORD_W-1:2], addr_beat_q + 1'b1);
                addr_beat_d = addr_beat_q + 1'b1;
              end else begin
                // Grant lost: this address phase completes, the rest waits.
                state_d     = B_ARB;
                htrans_d    = HTRANS_IDLE;
                next_beat_d = addr_beat_q + 1'b1;
              end
            end
            default: begin
              // B_DATA: the last data phase ended OKAY on this edge.
              state_d = B_IDLE;
            end
          endcase
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= B_IDLE;
      htrans_q     <= HTRANS_IDLE;
      hburst_q     <= HBURST_SINGLE;
      haddr_q      <= '0;
      hwdata_q     <= '0;
      hbusreq_q    <= 1'b0;
      hlock_q      <= 1'b0;
      base_addr_q  <= '0;
      last_beat_q  <= '0;
      singles_q    <= 1'b0;
      addr_beat_q  <= '0;
      next_beat_q  <= '0;
      data_valid_q <= 1'b0;
      data_beat_q  <= '0;
      data_addr_q  <= '0;
    end else begin
      state_q      <= state_d;
      htrans_q     <= htrans_d;
      hburst_q     <= hburst_d;
      haddr_q      <= haddr_d;
      hwdata_q     <= hwdata_d;
      hbusreq_q    <= hbusreq_d;
      hlock_q      <= hlock_d;
      base_addr_q  <= base_addr_d;
      last_beat_q  <= last_beat_d;
      singles_q    <= singles_d;
      addr_beat_q  <= addr_beat_d;
      next_beat_q  <= next_beat_d;
      data_valid_q <= data_valid_d;
      data_beat_q  <= data_beat_d;
      data_addr_q  <= data_addr_d;
    end
  end

  // Fixed transfer attributes, from flops like every other bus output.
  logic [2:0] hsize_q;
  logic [3:0] hprot_q;
  logic       hwrite_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hsize_q  <= HSIZE_WORD;
      hprot_q  <= HPROT_DATA_PRIV;
      hwrite_q <= 1'b1;
    end else begin
      hsize_q  <= HSIZE_WORD;
      hprot_q  <= HPROT_DATA_PRIV;
      hwrite_q <= 1'b1;
    end
  end

  assign hbusreq_o      = hbusreq_q;
  assign hlock_o        = hlock_q;
  assign htrans_o       = htrans_q;
  assign hburst_o       = hburst_q;
  assign hsize_o        = hsize_q;
  assign haddr_o        = haddr_q;
  assign hwrite_o       = hwrite_q;
  assign hwdata_o       = hwdata_q;
  assign hprot_o        = hprot_q;

  // The buffer is read one cycle ahead of the address phase that needs it.
  assign xfer.rd_beat   = addr_beat_d;
  assign xfer.done      = end_okay && (data_beat_q == last_beat_q) && (state_q != B_IDLE);
  assign xfer.fail      = end_error && (state_q != B_IDLE);
  assign xfer.fail_addr = data_addr_q;

endmodule
