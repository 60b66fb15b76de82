// Command-port arbiter checker: one owner, only the owner's events at the
// core, refused frames start no command, and the cross-transport ABORT only
// on the command byte of a refused frame (JTAG front end specification,
// section 9; system page, section 3). Reads the arbiter's ports.
module elver_cmd_arb_chk (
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
    input logic [7:0] spi_tx_byte,
    input logic [7:0] jtag_tx_byte,
    input logic       core_frame_start,
    input logic       core_tx_load,
    input logic [7:0] core_tx_byte,
    input logic       core_rx_valid,
    input logic [7:0] core_rx_byte,
    input logic       core_frame_end,
    input logic       core_frame_error,
    input logic       core_refused,
    input logic       abort
);

  localparam int unsigned SPI = 0;
  localparam int unsigned JTAG = 1;
  localparam logic [7:0] REFUSAL_BYTE = 8'hFF;
  localparam logic [7:0] ABORT_BYTE = 8'h31;

  // Per front end: its frame owns the port, or it was refused; a refused
  // frame whose command byte (its first complete byte) is still due.
  logic [1:0] own_q;
  logic [1:0] refused_q;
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
      own_q     <= '0;
      refused_q <= '0;
      cmd_due_q <= '0;
    end else begin
      own_q     <= owns_now & ~ends;
      refused_q <= refused_now & ~ends;
      cmd_due_q <= (cmd_due_q | refuse) & ~ends & ~rx_valid;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_arb_one_owner :
  assert property (!(own_q[SPI] && own_q[JTAG]))
  else $error("both front ends own the command port");

  a_arb_core_start :
  assert property (core_frame_start == (grant[SPI] || grant[JTAG]))
  else $error("core frame_start %b, granted starts %b", core_frame_start, grant);

  a_arb_owner_events :
  assert property ((core_tx_load == ((owns_now[SPI] && tx_load[SPI])
      || (owns_now[JTAG] && tx_load[JTAG])))
      && (core_rx_valid == ((owns_now[SPI] && rx_valid[SPI]) || (owns_now[JTAG] && rx_valid[JTAG])))
      && (core_frame_end == ((owns_now[SPI] && frame_end[SPI])
      || (owns_now[JTAG] && frame_end[JTAG])))
      && (core_frame_error == ((owns_now[SPI] && frame_error[SPI])
      || (owns_now[JTAG] && frame_error[JTAG]))))
  else $error("a command-port event of a front end that does not own the port reached the core");

  a_arb_byte_value :
  assert property (core_rx_valid |-> (core_rx_byte == (owns_now[SPI] ? spi_rx_byte : jtag_rx_byte)))
  else $error("core rx_byte %h is not the owner's byte", core_rx_byte);

  a_arb_refused_pulse :
  assert property (core_refused == (|refuse || |refused_in))
  else $error("core refused %b, refused starts %b", core_refused, refuse);

  a_arb_refusal_bytes :
  assert property ((spi_tx_byte == (blocked[SPI] ? REFUSAL_BYTE : core_tx_byte))
      && (jtag_tx_byte == (blocked[JTAG] ? REFUSAL_BYTE : core_tx_byte)))
  else
    $error(
        "byte to send %h / %h, not the refusal pattern or the core's byte",
        spi_tx_byte,
        jtag_tx_byte
    );

  a_arb_abort_cmd_byte :
  assert property (abort == (abort_byte[SPI] || abort_byte[JTAG]))
  else $error("abort_o %b, ABORT command bytes of refused frames %b", abort, abort_byte);

  c_arb_tie :
  cover property (frame_start[SPI] && frame_start[JTAG] && !port_owned);
  c_arb_abort_spi :
  cover property (abort_byte[SPI] && own_q[JTAG]);
  c_arb_abort_jtag :
  cover property (abort_byte[JTAG] && own_q[SPI]);
  c_arb_abort_later_byte :
  cover property (refused_q[JTAG] && !cmd_due_q[JTAG] && rx_valid[JTAG]
      && (jtag_rx_byte == ABORT_BYTE));

endmodule
