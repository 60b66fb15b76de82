// Bench model of the RAM wrapper with the ports of elver_ram_1r1w and an
// array that can carry injected faults (tb_mbist_fault_pkg). With no fault it
// behaves as the wrapper's behavioral array: one-cycle read, padding written
// 0, an unknown word on a read of the address written on the same edge.
module elver_ram_1r1w
  import elver_pkg::*;
  import tb_mbist_fault_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 24,
    parameter  int unsigned AW     = $clog2(DEPTH),
    localparam int unsigned PHYS_W = ram_phys_width(DEPTH, WIDTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [    AW-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic [    AW-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              test_mode_i,
    input  logic              test_we_i,
    input  logic [    AW-1:0] test_waddr_i,
    input  logic [PHYS_W-1:0] test_wdata_i,
    input  logic [    AW-1:0] test_raddr_i,
    output logic [PHYS_W-1:0] test_rdata_o
);

  // The array; the bench adds faults and copies it for its reference.
  fault_mem                 model;
  logic        [PHYS_W-1:0] rdata_q;
  // Same-edge read and write of one address, test writes and test reads
  // seen, for the bench's own checks.
  int unsigned              conflicts;
  int unsigned              test_writes;
  int unsigned              test_reads;

  initial begin
    model = new(DEPTH, PHYS_W);
    model.randomize_cells();
    conflicts   = 0;
    test_writes = 0;
    test_reads  = 0;
  end

  // Port selection of the memory test port (specification, section 17).
  logic              sel_we;
  logic [    AW-1:0] sel_waddr;
  logic [PHYS_W-1:0] sel_wdata;
  logic [    AW-1:0] sel_raddr;

  always_comb begin
    if (test_mode_i) begin
      sel_we    = test_we_i;
      sel_waddr = test_waddr_i;
      sel_wdata = test_wdata_i;
      sel_raddr = test_raddr_i;
    end else begin
      sel_we    = we_i;
      sel_waddr = waddr_i;
      sel_wdata = '0;
      sel_wdata[WIDTH-1:0] = wdata_i;
      sel_raddr = raddr_i;
    end
  end

  // A write's effects on other words (coupling, decoder faults) are seen by a
  // read of another address on the same edge: the March order has the write
  // of one address before the read of the next.
  longint edges;
  initial edges = 0;

  always @(posedge clk_i) begin
    edges++;
    model.now = edges;
    if (sel_we === 1'b1) begin
      model.write(int'(sel_waddr), word_t'(sel_wdata));
      if (test_mode_i) test_writes++;
    end
    if (sel_we === 1'b1 && sel_waddr == sel_raddr) begin
      rdata_q <= 'x;
      conflicts++;
    end else begin
      rdata_q <= PHYS_W'(model.read(int'(sel_raddr)));
    end
    if (test_mode_i && sel_we !== 1'b1) test_reads++;
  end

  assign rdata_o = rdata_q[WIDTH-1:0];
  assign test_rdata_o = rdata_q;

endmodule
