// SPI slave checker: a byte is delivered only after eight detected SCK rises
// of the same frame, and a CS release after one to seven bits is a framing
// error that delivers no byte until the next frame starts (specification
// section 12, "SPI"). Bound into elver_spi_slave; reads its synchronized pins.
module elver_spi_slave_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic sck_sync,
    input logic cs_n_sync,
    input logic cmd_frame_start,
    input logic cmd_rx_valid,
    input logic cmd_frame_end,
    input logic cmd_frame_error
);

  localparam int unsigned BIT_CNT_W = 3;
  localparam logic [BIT_CNT_W-1:0] BIT_LAST = 3'd7;

  // Reference bit count from the synchronized pins: a detected SCK rise with
  // CS_n low, not in the cycle of the CS_n fall, is a bit.
  logic                 sck_prev_q;
  logic                 cs_n_prev_q;
  logic [BIT_CNT_W-1:0] bits_q;
  logic                 byte_done_q;
  logic                 released_q;
  logic                 cs_fall;
  logic                 cs_rise;
  logic                 bit_seen;
  assign cs_fall  = !cs_n_sync && cs_n_prev_q;
  assign cs_rise  = cs_n_sync && !cs_n_prev_q;
  assign bit_seen = sck_sync && !sck_prev_q && !cs_n_sync && !cs_fall;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sck_prev_q  <= 1'b0;
      cs_n_prev_q <= 1'b1;
      bits_q      <= '0;
      byte_done_q <= 1'b0;
      released_q  <= 1'b0;
    end else begin
      sck_prev_q  <= sck_sync;
      cs_n_prev_q <= cs_n_sync;
      byte_done_q <= bit_seen && (bits_q == BIT_LAST);
      if (cs_fall || cs_rise) begin
        bits_q <= '0;
      end else if (bit_seen) begin
        bits_q <= bits_q + BIT_CNT_W'(1);
      end
      if (cmd_frame_start) begin
        released_q <= 1'b0;
      end else if (cmd_frame_error) begin
        released_q <= 1'b1;
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_spi_byte_after_eight_bits :
  assert property (cmd_rx_valid == byte_done_q)
  else
    $error(
        "byte cycle %0b, eighth bit of the frame one cycle before %0b", cmd_rx_valid, byte_done_q
    );

  a_spi_release_mid_byte :
  assert property (cmd_frame_error == (cs_rise && (bits_q != '0)))
  else $error("CS release after %0d bits not flagged as a framing error exactly", bits_q);

  a_spi_release_at_boundary :
  assert property (cmd_frame_end == (cs_rise && (bits_q == '0)))
  else $error("CS release at a byte boundary not a frame end exactly");

  a_spi_no_byte_after_release :
  assert property (!(released_q && cmd_rx_valid))
  else $error("byte delivered after a CS release mid-byte, before a new frame");

  c_spi_release_seven_bits :
  cover property (cmd_frame_error && (bits_q == BIT_LAST));

  c_spi_frame_after_release :
  cover property (released_q && cmd_frame_start);

endmodule
