// SPI mode 0 slave bit engine: synchronized pins, edge detection, byte
// assembly, MISO shifting, frame start, frame end and framing error.
module elver_spi_slave (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              spi_sck_i,
    input  logic              spi_cs_ni,
    input  logic              spi_mosi_i,
    output logic              spi_miso_o,
    output logic              spi_miso_oe_o,
           elver_cmd_if.front cmd
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BIT_CNT_W = $clog2(BYTE_W);
  localparam logic [BIT_CNT_W-1:0] BIT_FIRST = '0;
  localparam logic [BIT_CNT_W-1:0] BIT_LAST = BIT_CNT_W'(BYTE_W - 1);

  // Synchronizer lanes. All three pins share one synchronizer of one depth
  // so that a MOSI bit stays aligned with the SCK edge that samples it.
  localparam int unsigned PIN_SCK = 0;
  localparam int unsigned PIN_CS_N = 1;
  localparam int unsigned PIN_MOSI = 2;
  localparam int unsigned PIN_COUNT = 3;
  // Idle bus: SCK low, CS_n high, MOSI low.
  localparam logic [PIN_COUNT-1:0] PIN_IDLE = 3'b010;

  logic [PIN_COUNT-1:0] pins_sync;
  logic                 sck_sync;
  logic                 cs_n_sync;
  logic                 mosi_sync;
  logic                 sck_prev_q;
  logic                 cs_n_prev_q;
  logic                 sck_rise;
  logic                 cs_fall;
  logic                 cs_rise;
  logic                 bit_strobe;
  logic                 byte_done;
  logic [BIT_CNT_W-1:0] bit_count_q;
  logic [   BYTE_W-2:0] rx_shift_q;
  logic [   BYTE_W-2:0] tx_shift_q;
  logic [   BYTE_W-1:0] rx_byte_q;
  logic                 rx_valid_q;
  logic                 miso_q;
  logic                 miso_oe_q;

  elver_sync #(
      .WIDTH      (PIN_COUNT),
      .RESET_VALUE(PIN_IDLE)
  ) u_pin_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({spi_mosi_i, spi_cs_ni, spi_sck_i}),
      .q_o   (pins_sync)
  );

  assign sck_sync  = pins_sync[PIN_SCK];
  assign cs_n_sync = pins_sync[PIN_CS_N];
  assign mosi_sync = pins_sync[PIN_MOSI];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sck_prev_q  <= PIN_IDLE[PIN_SCK];
      cs_n_prev_q <= PIN_IDLE[PIN_CS_N];
    end else begin
      sck_prev_q  <= sck_sync;
      cs_n_prev_q <= cs_n_sync;
    end
  end

  assign sck_rise = sck_sync & ~sck_prev_q;
  assign cs_fall = ~cs_n_sync & cs_n_prev_q;
  assign cs_rise = cs_n_sync & ~cs_n_prev_q;
  // A frame start owns its cycle: an SCK rise seen together with the CS_n
  // fall violates the CS setup time and is not counted as a bit.
  assign bit_strobe = sck_rise & ~cs_n_sync & ~cs_fall;
  assign byte_done = bit_strobe & (bit_count_q == BIT_LAST);

  // The next byte to send is requested in the cycle that needs it, so that
  // its MSB leaves on the same edge as the bit count wraps.
  assign cmd.frame_start = cs_fall;
  assign cmd.tx_load = cs_fall | byte_done;
  assign cmd.frame_end = cs_rise & (bit_count_q == BIT_FIRST);
  assign cmd.frame_error = cs_rise & (bit_count_q != BIT_FIRST);
  assign cmd.rx_valid = rx_valid_q;
  assign cmd.rx_byte = rx_byte_q;
  // A lone SPI front end never refuses a frame.
  assign cmd.refused = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bit_count_q <= BIT_FIRST;
      rx_shift_q  <= '0;
      tx_shift_q  <= '0;
      miso_q      <= 1'b0;
      miso_oe_q   <= 1'b0;
    end else if (cs_fall) begin
      bit_count_q <= BIT_FIRST;
      tx_shift_q  <= cmd.tx_byte[BYTE_W-2:0];
      miso_q      <= cmd.tx_byte[BYTE_W-1];
      miso_oe_q   <= 1'b1;
    end else if (cs_rise) begin
      bit_count_q <= BIT_FIRST;
      tx_shift_q  <= '0;
      miso_q      <= 1'b0;
      miso_oe_q   <= 1'b0;
    end else if (bit_strobe) begin
      bit_count_q <= bit_count_q + BIT_CNT_W'(1);
      rx_shift_q  <= {rx_shift_q[BYTE_W-3:0], mosi_sync};
      if (byte_done) begin
        tx_shift_q <= cmd.tx_byte[BYTE_W-2:0];
        miso_q     <= cmd.tx_byte[BYTE_W-1];
      end else begin
        tx_shift_q <= {tx_shift_q[BYTE_W-3:0], 1'b0};
        miso_q     <= tx_shift_q[BYTE_W-2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_byte_q  <= '0;
    end else begin
      rx_valid_q <= byte_done;
      if (byte_done) begin
        rx_byte_q <= {rx_shift_q, mosi_sync};
      end
    end
  end

  assign spi_miso_o = miso_q;
  assign spi_miso_oe_o = miso_oe_q;

endmodule
