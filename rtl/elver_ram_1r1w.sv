// RAM wrapper: one write port, one synchronous read port (data one cycle
// after the address). Simulation and lint use the behavioral array; the IHP
// SG13G2 implementation build defines ELVER_SRAM_MACROS and gets the PDK's
// two-port SRAM macros for the 64-word memories. Contents are not reset.
module elver_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 24,
    parameter int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [   AW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic [   AW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // A define rather than a parameter alone: the macro cells exist only in
  // the flow's libraries, so the RTL simulators and linters never see their
  // names, and the flow sets it through VERILOG_DEFINES alone. The macros
  // are 64 words deep; smaller buffers stay flop arrays.
`ifdef ELVER_SRAM_MACROS
  localparam int unsigned MACRO_DEPTH = 64;
  localparam bit USE_MACROS = (DEPTH == MACRO_DEPTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef ELVER_SRAM_MACROS
    localparam int unsigned NARROW_W = 22;
    localparam int unsigned WIDE_W = 32;
    // Smallest tiling in area (LEF): one 64x22 up to 22 bits, one 64x32 up to
    // 32 bits, two 64x22 up to 44 bits (78,768 um2 against 92,004 um2 for a
    // 64x32 beside a 64x22).
    localparam int unsigned TILE_W = (WIDTH > NARROW_W && WIDTH <= WIDE_W) ? WIDE_W : NARROW_W;
    localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned PADDED_W = TILES * TILE_W;
    localparam int unsigned MAX_W = 2 * NARROW_W;

    logic [PADDED_W-1:0] wdata_padded;
    logic [PADDED_W-1:0] rdata_padded;
    // Port A of every macro only writes (REN low): its data output never
    // changes and is left unread.
    logic [PADDED_W-1:0] write_port_dout;

    if (WIDTH > MAX_W) begin : g_no_macro
      $error("elver_ram_1r1w: no SRAM macro tiling for this WIDTH");
    end

    // Padding bits are written as zero and their read data is left unread.
    always_comb begin
      wdata_padded = '0;
      wdata_padded[WIDTH-1:0] = wdata_i;
    end

    // Port A writes and port B reads every cycle, as the behavioral array
    // does. A disabled port (MEN low) does nothing; DLY is tied high as the
    // macro's datasheet requires.
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (TILE_W == WIDE_W) begin : g_wide
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk_i),
            .A_MEN (we_i),
            .A_WEN (we_i),
            .A_REN (1'b0),
            .A_ADDR(waddr_i),
            .A_DIN (wdata_padded[tile*TILE_W+:TILE_W]),
            .A_DLY (1'b1),
            .A_DOUT(write_port_dout[tile*TILE_W+:TILE_W]),
            .B_CLK (clk_i),
            .B_MEN (1'b1),
            .B_WEN (1'b0),
            .B_REN (1'b1),
            .B_ADDR(raddr_i),
            .B_DIN ({TILE_W{1'b0}}),
            .B_DLY (1'b1),
            .B_DOUT(rdata_padded[tile*TILE_W+:TILE_W])
        );
      end else begin : g_narrow
        RM_IHPSG13_2P_64x22_c2 u_macro (
            .A_CLK (clk_i),
            .A_MEN (we_i),
            .A_WEN (we_i),
            .A_REN (1'b0),
            .A_ADDR(waddr_i),
            .A_DIN (wdata_padded[tile*TILE_W+:TILE_W]),
            .A_DLY (1'b1),
            .A_DOUT(write_port_dout[tile*TILE_W+:TILE_W]),
            .B_CLK (clk_i),
            .B_MEN (1'b1),
            .B_WEN (1'b0),
            .B_REN (1'b1),
            .B_ADDR(raddr_i),
            .B_DIN ({TILE_W{1'b0}}),
            .B_DLY (1'b1),
            .B_DOUT(rdata_padded[tile*TILE_W+:TILE_W])
        );
      end
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];
`endif
  end else begin : g_array
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // The macros have no conflict handling: a read of the address written on
    // the same edge is undefined. The model returns an unknown word there (X,
    // or a random value under x-assign), so any user relying on it fails.
    always_ff @(posedge clk_i) begin
      if (we_i && (waddr_i == raddr_i)) begin
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
