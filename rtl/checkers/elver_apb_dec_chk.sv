// System APB decoder checker, from the system page, section 5: region PSEL
// one-hot or zero and routed by PADDR[15:12], the shared request signals,
// every access completed, and the response pins following only the region
// noted at the end of the setup phase. Bound into elver_apb_dec.
module elver_apb_dec_chk
  import elver_sys_pkg::*;
#(
    parameter logic [APB_SLAVES-1:0] REGION_PRESENT_P = '1,
    // Access-phase cycles after which an access counts as hung. The
    // project's slaves answer in the first access cycle; the bound leaves
    // room for slaves that add wait states.
    parameter int unsigned MAX_ACCESS_CYCLES_P = 16
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        psel,
    input logic                        penable,
    input logic                        pwrite,
    input logic [SYS_APB_AW-1:0]       paddr,
    input logic [          31:0]       pwdata,
    input logic [          31:0]       prdata,
    input logic                        pready,
    input logic                        pslverr,
    input logic [APB_SLAVES-1:0]       slv_psel,
    input logic                        slv_penable,
    input logic                        slv_pwrite,
    input logic [ REGION_AW-1:0]       slv_paddr,
    input logic [          31:0]       slv_pwdata,
    input logic [APB_SLAVES-1:0][31:0] slv_prdata,
    input logic [APB_SLAVES-1:0]       slv_pready,
    input logic [APB_SLAVES-1:0]       slv_pslverr
);

  localparam int unsigned COUNT_W = $clog2(MAX_ACCESS_CYCLES_P + 1) + 1;

  logic                    setup;
  logic                    access;
  logic [REGION_SEL_W-1:0] region;
  logic [  APB_SLAVES-1:0] addressed;
  assign setup  = psel && !penable;
  assign access = psel && penable;
  assign region = paddr[SYS_APB_AW-1:REGION_AW];

  // A region takes an access only when it has a slave; every other access,
  // to an absent region or past region 3, belongs to the decoder.
  always_comb begin
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      addressed[slave] = REGION_PRESENT_P[slave] && (region == REGION_SEL_W'(slave));
    end
  end

  // Owner of the access in progress, noted on the edge that ends its setup
  // phase and released on the edge after its completion.
  logic [APB_SLAVES-1:0] owner_q;
  logic                  decoder_owns_q;
  logic [   COUNT_W-1:0] access_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owner_q         <= '0;
      decoder_owns_q  <= 1'b0;
      access_cycles_q <= '0;
    end else if (setup) begin
      owner_q         <= addressed;
      decoder_owns_q  <= (addressed == '0);
      access_cycles_q <= '0;
    end else if (!access || pready) begin
      owner_q         <= '0;
      decoder_owns_q  <= 1'b0;
      access_cycles_q <= '0;
    end else if (access_cycles_q != '1) begin
      access_cycles_q <= access_cycles_q + 1'b1;
    end
  end

  // The response the master must see: the owner's flops only, the
  // decoder's own PREADY with PSLVERR for an access no slave takes, zero
  // otherwise.
  logic [31:0] expected_prdata;
  logic        expected_pready;
  logic        expected_pslverr;

  always_comb begin
    expected_prdata  = '0;
    expected_pready  = decoder_owns_q;
    expected_pslverr = decoder_owns_q;
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      if (owner_q[slave]) begin
        expected_prdata  = slv_prdata[slave];
        expected_pready  = slv_pready[slave];
        expected_pslverr = slv_pslverr[slave];
      end
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ---------------------------------------------------------- request side

  a_apb_dec_psel_onehot :
  assert property ($onehot0(slv_psel))
  else $error("APB decoder: region PSEL %b not one-hot or zero", slv_psel);

  a_apb_dec_psel_route :
  assert property (disable iff (1'b0) slv_psel == (psel ? addressed : '0))
  else $error("APB decoder: region PSEL %b for PSEL %b at PADDR 0x%04h", slv_psel, psel, paddr);

  a_apb_dec_shared :
  assert property (disable iff (1'b0)
      (slv_penable == penable) && (slv_pwrite == pwrite)
      && (slv_paddr == paddr[REGION_AW-1:0]) && (slv_pwdata == pwdata))
  else $error("APB decoder: PENABLE, PWRITE, PADDR[11:0] or PWDATA not passed to the regions");

  // ------------------------------------------------------- completion

  a_apb_dec_void_completes :
  assert property ((setup && (addressed == '0)) |=> (pready && pslverr && (prdata == '0)))
  else $error("APB decoder: access to PADDR 0x%04h not completed with PSLVERR", $past(paddr));

  a_apb_dec_no_hang :
  assert property (access |-> (access_cycles_q < COUNT_W'(MAX_ACCESS_CYCLES_P)))
  else $error("APB decoder: access not completed in %0d cycles", MAX_ACCESS_CYCLES_P);

  // --------------------------------------------------------- response

  a_apb_dec_response_owner :
  assert property ((prdata == expected_prdata) && (pready == expected_pready)
      && (pslverr == expected_pslverr))
  else
    $error(
        "APB decoder: response PRDATA 0x%08h PREADY %b PSLVERR %b, owner %b expects 0x%08h %b %b",
        prdata,
        pready,
        pslverr,
        owner_q,
        expected_prdata,
        expected_pready,
        expected_pslverr
    );

  a_apb_dec_reset_values :
  assert property (disable iff (1'b0) !rst_ni |=> (!pready && !pslverr && (prdata == '0)))
  else $error("APB decoder: response pins not zero after reset");

  // ------------------------------------------ requester rules (assumed)

  m_apb_dec_setup_then_access :
  assert property (setup |=> access)
  else $error("APB requester: setup phase not followed by an access phase");

  m_apb_dec_access_stable :
  assert property (access |-> ($stable(paddr) && $stable(pwrite) && (!pwrite || $stable(pwdata))))
  else $error("APB requester: PADDR, PWRITE or PWDATA changed during the access");

  m_apb_dec_access_held :
  assert property ((access && !pready) |=> access)
  else $error("APB requester: access phase left before PREADY");

  // ----------------------------------------------------------- covers

  c_apb_dec_void_access :
  cover property (access && pready && decoder_owns_q);

  c_apb_dec_wait_state :
  cover property (access && !pready && (owner_q != '0));

  c_apb_dec_back_to_back :
  cover property (access && pready ##1 setup);

  c_apb_dec_slave_error :
  cover property (access && pready && pslverr && (owner_q != '0));

endmodule
