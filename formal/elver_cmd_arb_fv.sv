// Formal harness: the command-port arbiter between two free front ends that
// keep the command-port event rules; one owner, only the owner's events at
// the core, refused frames start no command, and the cross-transport ABORT
// only on the command byte of a refused frame (JTAG front end
// specification, section 9; system page, section 3).
module elver_cmd_arb_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] frame_start,
    input logic [1:0] tx_load,
    input logic [1:0] rx_valid,
    input logic [7:0] spi_rx_byte,
    input logic [7:0] jtag_rx_byte,
    input logic [1:0] frame_end,
    input logic [1:0] frame_error,
    input logic [1:0] refused_in,
    input logic [7:0] core_tx_byte
);

  localparam int unsigned SPI = 0;
  localparam int unsigned JTAG = 1;
  localparam logic [7:0] REFUSAL_BYTE = 8'hFF;
  localparam logic [7:0] ABORT_BYTE = 8'h31;

  elver_cmd_if spi_bus ();
  elver_cmd_if jtag_bus ();
  elver_cmd_if core_bus ();
  logic abort;

  assign spi_bus.frame_start  = frame_start[SPI];
  assign spi_bus.tx_load      = tx_load[SPI];
  assign spi_bus.rx_valid     = rx_valid[SPI];
  assign spi_bus.rx_byte      = spi_rx_byte;
  assign spi_bus.frame_end    = frame_end[SPI];
  assign spi_bus.frame_error  = frame_error[SPI];
  assign spi_bus.refused      = refused_in[SPI];
  assign jtag_bus.frame_start = frame_start[JTAG];
  assign jtag_bus.tx_load     = tx_load[JTAG];
  assign jtag_bus.rx_valid    = rx_valid[JTAG];
  assign jtag_bus.rx_byte     = jtag_rx_byte;
  assign jtag_bus.frame_end   = frame_end[JTAG];
  assign jtag_bus.frame_error = frame_error[JTAG];
  assign jtag_bus.refused     = refused_in[JTAG];
  assign core_bus.tx_byte     = core_tx_byte;

  elver_cmd_arb u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .spi    (spi_bus.host),
      .jtag   (jtag_bus.host),
      .core   (core_bus.front),
      .abort_o(abort)
  );

  // Each front end's frame, and whether it owns the port or was refused.
  logic [1:0] in_frame_q;
  logic [1:0] own_q;
  logic [1:0] refused_q;
  // A refused frame whose command byte (its first complete byte) is due.
  logic [1:0] cmd_due_q;
  logic [1:0] ends;
  logic       port_owned;
  logic [1:0] grant;
  logic [1:0] refuse;
  logic [1:0] owns_now;
  logic [1:0] refused_now;
  logic [1:0] blocked;
  logic [1:0] abort_byte;

  assign ends = frame_end | frame_error;
  // The port is owned for the whole cycle in which its frame ends.
  assign port_owned = |own_q;
  assign grant[SPI] = frame_start[SPI] && !port_owned;
  // SPI wins a tie.
  assign grant[JTAG] = frame_start[JTAG] && !port_owned && !frame_start[SPI];
  assign refuse = frame_start & ~grant;
  assign owns_now = own_q | grant;
  assign refused_now = refused_q | refuse;
  assign blocked[SPI] = refused_now[SPI] || owns_now[JTAG];
  assign blocked[JTAG] = refused_now[JTAG] || owns_now[SPI];
  assign abort_byte[SPI] = cmd_due_q[SPI] && rx_valid[SPI] && (spi_rx_byte == ABORT_BYTE);
  assign abort_byte[JTAG] = cmd_due_q[JTAG] && rx_valid[JTAG] && (jtag_rx_byte == ABORT_BYTE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= '0;
      own_q      <= '0;
      refused_q  <= '0;
      cmd_due_q  <= '0;
    end else begin
      in_frame_q <= (in_frame_q | frame_start) & ~ends;
      own_q      <= owns_now & ~ends;
      refused_q  <= refused_now & ~ends;
      cmd_due_q  <= (cmd_due_q | refuse) & ~ends & ~rx_valid;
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
      // The command-port event rules of each front end: a frame starts with
      // a tx_load outside a frame; bytes, loads and one end or framing
      // error only inside it, never in its start cycle.
      for (int side = 0; side < 2; side++) begin
        assume (!frame_start[side] || (!in_frame_q[side] && tx_load[side]));
        assume (in_frame_q[side] || frame_start[side] || !tx_load[side]);
        assume (in_frame_q[side] || !(rx_valid[side] || ends[side]));
        assume (!(frame_end[side] && frame_error[side]));
      end

      if (rst_ni) begin
        // At most one owner, and the arbiter's owner is the page's.
        a_one_owner : assert (!(own_q[SPI] && own_q[JTAG]));
        a_owner_reg : assert (u_arb.owner_q == (own_q[SPI] ? 2'd1 : own_q[JTAG] ? 2'd2 : 2'd0));
        // Only the owner's events reach the core, and a refused frame
        // starts no command: its start, bytes and end reach nothing.
        a_core_start : assert (core_bus.frame_start == (grant[SPI] || grant[JTAG]));
        a_core_load :
        assert (core_bus.tx_load == ((owns_now[SPI] && tx_load[SPI])
            || (owns_now[JTAG] && tx_load[JTAG])));
        a_core_byte :
        assert (core_bus.rx_valid == ((owns_now[SPI] && rx_valid[SPI])
            || (owns_now[JTAG] && rx_valid[JTAG])));
        a_core_byte_value :
        assert (!core_bus.rx_valid
            || (core_bus.rx_byte == (owns_now[SPI] ? spi_rx_byte : jtag_rx_byte)));
        a_core_end :
        assert (core_bus.frame_end == ((owns_now[SPI] && frame_end[SPI])
            || (owns_now[JTAG] && frame_end[JTAG])));
        a_core_error :
        assert (core_bus.frame_error == ((owns_now[SPI] && frame_error[SPI])
            || (owns_now[JTAG] && frame_error[JTAG])));
        a_no_refused_byte :
        assert (!core_bus.rx_valid || !((refused_now[SPI] && rx_valid[SPI] && !owns_now[JTAG])
            || (refused_now[JTAG] && rx_valid[JTAG] && !owns_now[SPI])));
        a_core_refused : assert (core_bus.refused == (|refuse || |refused_in));
        // The refusal pattern while blocked, the core's byte otherwise.
        a_spi_tx : assert (spi_bus.tx_byte == (blocked[SPI] ? REFUSAL_BYTE : core_tx_byte));
        a_jtag_tx : assert (jtag_bus.tx_byte == (blocked[JTAG] ? REFUSAL_BYTE : core_tx_byte));
        // The cross-transport ABORT: exactly in the byte cycle of an ABORT
        // command byte of a refused frame; never a later byte, never a
        // granted frame.
        a_abort_only_cmd_byte : assert (abort == (abort_byte[SPI] || abort_byte[JTAG]));
        a_abort_refused_only :
        assert (!abort || (refused_now[SPI] && rx_valid[SPI])
            || (refused_now[JTAG] && rx_valid[JTAG]));
        // Invariants that make the proof inductive.
        a_inv_refused : assert ({u_arb.jtag_refused_q, u_arb.spi_refused_q} == refused_q);
        a_inv_cmd_due : assert ({u_arb.jtag_cmd_due_q, u_arb.spi_cmd_due_q} == cmd_due_q);
        a_inv_frames : assert (((own_q | refused_q) & ~in_frame_q) == '0);
        a_inv_due_refused : assert ((cmd_due_q & ~refused_q) == '0);
        a_inv_not_both : assert ((own_q & refused_q) == '0);

        // Reachability of the antecedents, for the cover task.
        c_tie : cover (frame_start[SPI] && frame_start[JTAG] && !port_owned);
        c_end_and_start : cover (own_q[SPI] && ends[SPI] && frame_start[JTAG]);
        c_abort_spi : cover (abort_byte[SPI] && own_q[JTAG]);
        c_abort_jtag : cover (abort_byte[JTAG] && own_q[SPI]);
        c_abort_later_byte :
        cover (refused_q[JTAG] && !cmd_due_q[JTAG] && rx_valid[JTAG] && (jtag_rx_byte == ABORT_BYTE));
        c_abort_after_owner_end : cover (abort_byte[SPI] && !port_owned);
        c_regrant : cover (grant[JTAG] && refused_q[SPI]);
      end
    end
  end

endmodule
