// RAM wrapper: one write port, one synchronous read port (data one cycle
// after the address), and a memory test port at the physical word width.
// Simulation and lint use the behavioral array; the IHP SG13G2 implementation
// build defines ELVER_SRAM_MACROS and gets the PDK's two-port SRAM macros for
// the 64-word memories. Contents are not reset.
module elver_ram_1r1w
  import elver_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 24,
    parameter  int unsigned AW     = $clog2(DEPTH),
    // Physical word width, padding bits included (package, memory test).
    localparam int unsigned PHYS_W = ram_phys_width(DEPTH, WIDTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [    AW-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [    AW-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    // memory test port: while test_mode_i is high it owns both ports
    input  logic              test_mode_i,
    input  logic              test_we_i,
    input  logic [    AW-1:0] test_waddr_i,
    input  logic [PHYS_W-1:0] test_wdata_i,
    input  logic [    AW-1:0] test_raddr_i,
    output logic [PHYS_W-1:0] test_rdata_o
);

  // A define rather than a parameter alone: the macro cells exist only in
  // the flow's libraries, so the RTL simulators and linters never see their
  // names, and the flow sets it through VERILOG_DEFINES alone. The macros
  // are 64 words deep; smaller buffers stay flop arrays.
`ifdef ELVER_SRAM_MACROS
  localparam bit USE_MACROS = (DEPTH == RAM_MACRO_DEPTH);
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Port selection in front of the array or the macros. The functional
  // write pads the physical word with zeros, so that both builds hold the
  // same word and a memory test reads the same padding.
  logic              array_we;
  logic [    AW-1:0] array_waddr;
  logic [PHYS_W-1:0] array_wdata;
  logic [    AW-1:0] array_raddr;
  logic [PHYS_W-1:0] array_rdata;

  always_comb begin
    if (test_mode_i) begin
      array_we    = test_we_i;
      array_waddr = test_waddr_i;
      array_wdata = test_wdata_i;
      array_raddr = test_raddr_i;
    end else begin
      array_we               = we_i;
      array_waddr            = waddr_i;
      array_wdata            = '0;
      array_wdata[WIDTH-1:0] = wdata_i;
      array_raddr            = raddr_i;
    end
  end

  if (USE_MACROS) begin : g_macros
`ifdef ELVER_SRAM_MACROS
    // Smallest tiling in area (LEF): one 64x22 up to 22 bits, one 64x32 up to
    // 32 bits, two 64x22 up to 44 bits (78,768 um2 against 92,004 um2 for a
    // 64x32 beside a 64x22). The package functions give the tiling, so that
    // the behavioral array has the same physical width.
    localparam int unsigned TILE_W = ram_tile_width(DEPTH, WIDTH);
    localparam int unsigned TILES = PHYS_W / TILE_W;
    localparam int unsigned MAX_W = 2 * RAM_NARROW_W;

    // Port A of every macro only writes (REN low): its data output never
    // changes and is left unread.
    logic [PHYS_W-1:0] write_port_dout;

    if (WIDTH > MAX_W) begin : g_no_macro
      $error("elver_ram_1r1w: no SRAM macro tiling for this WIDTH");
    end

    // Port A writes and port B reads every cycle, as the behavioral array
    // does. A disabled port (MEN low) does nothing; DLY is tied high as the
    // macro's datasheet requires.
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (TILE_W == RAM_WIDE_W) begin : g_wide
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk_i),
            .A_MEN (array_we),
            .A_WEN (array_we),
            .A_REN (1'b0),
            .A_ADDR(array_waddr),
            .A_DIN (array_wdata[tile*TILE_W+:TILE_W]),
            .A_DLY (1'b1),
            .A_DOUT(write_port_dout[tile*TILE_W+:TILE_W]),
            .B_CLK (clk_i),
            .B_MEN (1'b1),
            .B_WEN (1'b0),
            .B_REN (1'b1),
            .B_ADDR(array_raddr),
            .B_DIN ({TILE_W{1'b0}}),
            .B_DLY (1'b1),
            .B_DOUT(array_rdata[tile*TILE_W+:TILE_W])
        );
      end else begin : g_narrow
        RM_IHPSG13_2P_64x22_c2 u_macro (
            .A_CLK (clk_i),
            .A_MEN (array_we),
            .A_WEN (array_we),
            .A_REN (1'b0),
            .A_ADDR(array_waddr),
            .A_DIN (array_wdata[tile*TILE_W+:TILE_W]),
            .A_DLY (1'b1),
            .A_DOUT(write_port_dout[tile*TILE_W+:TILE_W]),
            .B_CLK (clk_i),
            .B_MEN (1'b1),
            .B_WEN (1'b0),
            .B_REN (1'b1),
            .B_ADDR(array_raddr),
            .B_DIN ({TILE_W{1'b0}}),
            .B_DLY (1'b1),
            .B_DOUT(array_rdata[tile*TILE_W+:TILE_W])
        );
      end
    end
`endif
  end else begin : g_array
    logic [PHYS_W-1:0] mem_q[DEPTH];
    logic [PHYS_W-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (array_we) begin
        mem_q[array_waddr] <= array_wdata;
      end
    end

    // The macros have no conflict handling: a read of the address written on
    // the same edge is undefined. The model returns an unknown word there (X,
    // or a random value under x-assign), so any user relying on it fails.
    always_ff @(posedge clk_i) begin
      if (array_we && (array_waddr == array_raddr)) begin
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem_q[array_raddr];
      end
    end

    assign array_rdata = rdata_q;
  end

  // The padding bits of the functional read are left unread.
  assign rdata_o      = array_rdata[WIDTH-1:0];
  assign test_rdata_o = array_rdata;

endmodule
