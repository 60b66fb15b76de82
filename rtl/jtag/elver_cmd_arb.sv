// Command-port arbiter: the SPI and JTAG front ends share one host command
// port. The first frame to start owns the port until it ends; a frame
// started on the other transport meanwhile is refused, but its ABORT command
// byte still stops the sequencer (abort_o). SPI wins a tie.
module elver_cmd_arb (
    input  logic              clk_i,
    input  logic              rst_ni,
           elver_cmd_if.host  spi,
           elver_cmd_if.host  jtag,
           elver_cmd_if.front core,
    // cross-transport ABORT: to the core's external stop request
    output logic              abort_o
);

  // Every byte a refused frame sends: state field 7 is no run state, so a
  // host can tell it from a status summary.
  localparam logic [7:0] REFUSAL_BYTE = 8'hFF;
  // The host command code of ABORT (sequencer specification, section 12),
  // which a refused frame may still carry. The arbiter knows no other command
  // and, like the front ends, does without the sequencer package.
  localparam logic [7:0] ABORT_BYTE = 8'h31;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_SPI  = 2'd1,
    OWNER_JTAG = 2'd2
  } owner_e;

  owner_e owner_q;
  owner_e owner_now;
  logic   spi_refused_q;
  logic   jtag_refused_q;
  // A refused frame whose first complete byte, its command, is still to come.
  logic   spi_cmd_due_q;
  logic   jtag_cmd_due_q;
  logic   spi_grant;
  logic   jtag_grant;
  logic   spi_refuse;
  logic   jtag_refuse;
  logic   spi_owns;
  logic   jtag_owns;
  logic   spi_blocked;
  logic   jtag_blocked;
  logic   owner_done;

  // A start is granted only on a free port; SPI takes a same-cycle tie. The
  // port counts as owned for the whole cycle in which its frame ends.
  assign spi_grant   = spi.frame_start & (owner_q == OWNER_NONE);
  assign jtag_grant  = jtag.frame_start & (owner_q == OWNER_NONE) & ~spi.frame_start;
  assign spi_refuse  = spi.frame_start & ~spi_grant;
  assign jtag_refuse = jtag.frame_start & ~jtag_grant;

  // Owner in this cycle: the registered owner, or the front end granted now,
  // so that the granted frame_start and its tx_load reach the core in the
  // same cycle and no command-port event is delayed.
  always_comb begin
    if (spi_grant) begin
      owner_now = OWNER_SPI;
    end else if (jtag_grant) begin
      owner_now = OWNER_JTAG;
    end else begin
      owner_now = owner_q;
    end
  end

  assign spi_owns = (owner_now == OWNER_SPI);
  assign jtag_owns = (owner_now == OWNER_JTAG);
  assign owner_done = (spi_owns & (spi.frame_end | spi.frame_error))
                    | (jtag_owns & (jtag.frame_end | jtag.frame_error));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q <= OWNER_NONE;
    end else if (owner_done) begin
      owner_q <= OWNER_NONE;
    end else begin
      owner_q <= owner_now;
    end
  end

  // A refused frame stays refused to its own end, even after the owner's
  // frame has ended.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spi_refused_q  <= 1'b0;
      jtag_refused_q <= 1'b0;
    end else begin
      if (spi_refuse) begin
        spi_refused_q <= 1'b1;
      end else if (spi.frame_end || spi.frame_error) begin
        spi_refused_q <= 1'b0;
      end
      if (jtag_refuse) begin
        jtag_refused_q <= 1'b1;
      end else if (jtag.frame_end || jtag.frame_error) begin
        jtag_refused_q <= 1'b0;
      end
    end
  end

  // Only the command byte of a refused frame counts: later bytes are payload.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spi_cmd_due_q  <= 1'b0;
      jtag_cmd_due_q <= 1'b0;
    end else begin
      if (spi_refuse) begin
        spi_cmd_due_q <= 1'b1;
      end else if (spi.rx_valid || spi.frame_end || spi.frame_error) begin
        spi_cmd_due_q <= 1'b0;
      end
      if (jtag_refuse) begin
        jtag_cmd_due_q <= 1'b1;
      end else if (jtag.rx_valid || jtag.frame_end || jtag.frame_error) begin
        jtag_cmd_due_q <= 1'b0;
      end
    end
  end

  // Combinational in the byte cycle, as the owner's ABORT is in the host
  // controller: the safe state follows on the next edge.
  assign abort_o = (spi_cmd_due_q & spi.rx_valid & (spi.rx_byte == ABORT_BYTE))
                 | (jtag_cmd_due_q & jtag.rx_valid & (jtag.rx_byte == ABORT_BYTE));

  // A front end sends the refusal pattern while the other one owns the port
  // or while its own frame is refused; otherwise it sees the core's byte.
  assign spi_blocked = jtag_owns | spi_refuse | spi_refused_q;
  assign jtag_blocked = spi_owns | jtag_refuse | jtag_refused_q;
  assign spi.tx_byte = spi_blocked ? REFUSAL_BYTE : core.tx_byte;
  assign jtag.tx_byte = jtag_blocked ? REFUSAL_BYTE : core.tx_byte;

  // Only the owner's events reach the core.
  assign core.frame_start = spi_grant | jtag_grant;
  assign core.tx_load = (spi_owns & spi.tx_load) | (jtag_owns & jtag.tx_load);
  assign core.rx_valid = (spi_owns & spi.rx_valid) | (jtag_owns & jtag.rx_valid);
  assign core.rx_byte = jtag_owns ? jtag.rx_byte : spi.rx_byte;
  assign core.frame_end = (spi_owns & spi.frame_end) | (jtag_owns & jtag.frame_end);
  assign core.frame_error = (spi_owns & spi.frame_error) | (jtag_owns & jtag.frame_error);
  assign core.refused = spi_refuse | jtag_refuse | spi.refused | jtag.refused;

endmodule
