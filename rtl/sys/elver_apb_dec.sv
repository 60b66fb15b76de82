// System APB address decoder: PADDR[15:12] selects one of the 4 KB register
// regions of the companion blocks; an access to a region with no slave, or
// past the last region, is completed by the decoder itself with PSLVERR.
module elver_apb_dec
  import elver_sys_pkg::*;
#(
    // Bit r set: region r has a slave.
    parameter logic [APB_SLAVES-1:0] REGION_PRESENT_P = '1,
    // AMBA 3 APB data width of every register slave.
    localparam int unsigned APB_DATA_W = 32
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // master side: the system APB slave port
    input  logic                                  apb_psel_i,
    input  logic                                  apb_penable_i,
    input  logic                                  apb_pwrite_i,
    input  logic [SYS_APB_AW-1:0]                 apb_paddr_i,
    input  logic [APB_DATA_W-1:0]                 apb_pwdata_i,
    output logic [APB_DATA_W-1:0]                 apb_prdata_o,
    output logic                                  apb_pready_o,
    output logic                                  apb_pslverr_o,
    // region side: one PSEL and one response per region; the rest is shared
    output logic [APB_SLAVES-1:0]                 slv_psel_o,
    output logic                                  slv_penable_o,
    output logic                                  slv_pwrite_o,
    output logic [ REGION_AW-1:0]                 slv_paddr_o,
    output logic [APB_DATA_W-1:0]                 slv_pwdata_o,
    input  logic [APB_SLAVES-1:0][APB_DATA_W-1:0] slv_prdata_i,
    input  logic [APB_SLAVES-1:0]                 slv_pready_i,
    input  logic [APB_SLAVES-1:0]                 slv_pslverr_i
);

  logic [REGION_SEL_W-1:0] region;
  logic [  APB_SLAVES-1:0] region_hit;
  logic                    setup;
  logic                    done;
  // Region whose access is in progress, from its setup phase to the cycle
  // in which it completes: only its response reaches the master.
  logic [  APB_SLAVES-1:0] owner_q;
  // The decoder's own response to an access that no slave takes.
  logic                    void_ready_q;
  logic [  APB_DATA_W-1:0] owned_rdata;

  assign region = apb_paddr_i[SYS_APB_AW-1:REGION_AW];
  assign setup  = apb_psel_i & ~apb_penable_i;
  assign done   = apb_psel_i & apb_penable_i & apb_pready_o;

  always_comb begin
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      region_hit[slave] = REGION_PRESENT_P[slave] & (region == REGION_SEL_W'(slave));
    end
  end

  // PADDR is stable from the setup phase to the end of the access, so the
  // region PSEL follows it combinationally and a slave sees its own setup.
  assign slv_psel_o    = apb_psel_i ? region_hit : '0;
  assign slv_penable_o = apb_penable_i;
  assign slv_pwrite_o  = apb_pwrite_i;
  assign slv_paddr_o   = apb_paddr_i[REGION_AW-1:0];
  assign slv_pwdata_o  = apb_pwdata_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q      <= '0;
      void_ready_q <= 1'b0;
    end else begin
      if (setup) begin
        owner_q <= region_hit;
      end else if (done || !apb_psel_i) begin
        owner_q <= '0;
      end
      // PREADY in the cycle after the setup phase, as every slave answers.
      void_ready_q <= setup & (region_hit == '0);
    end
  end

  // The response pins are an AND-OR of flops (the slaves' response flops,
  // gated by the owner flops, and the decoder's own): no path from an input.
  always_comb begin
    owned_rdata = '0;
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      owned_rdata = owned_rdata | (owner_q[slave] ? slv_prdata_i[slave] : '0);
    end
  end

  assign apb_prdata_o  = owned_rdata;
  assign apb_pready_o  = void_ready_q | ((owner_q & slv_pready_i) != '0);
  assign apb_pslverr_o = void_ready_q | ((owner_q & slv_pslverr_i) != '0);

endmodule
