// AMBA 3 APB slave protocol checker for the drain engine's register port:
// the requester's setup and access phase rules, and the drain engine
// specification's slave timing (section 3): PREADY exactly in the cycle after
// a setup phase, PRDATA and PSLVERR zero outside the access phase.
module elver_apb_slave_chk #(
    parameter int unsigned ADDR_W = 12
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [      31:0] pwdata,
    input logic [      31:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  logic setup;
  logic access;
  assign setup  = psel && !penable;
  assign access = psel && penable;

  logic setup_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      setup_q <= 1'b0;
    end else begin
      setup_q <= setup;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // The outputs in the cycle after an edge that sampled reset.
  a_reset_values :
  assert property (disable iff (1'b0) !rst_ni |=> (!pready && !pslverr && (prdata == '0)))
  else $error("APB outputs not zero after reset");

  // Requester rules: an access phase follows a setup phase, with the same
  // address, direction and write data, and ends when PREADY is high.
  m_access_after_setup :
  assert property (access |-> setup_q)
  else $error("PENABLE without a setup phase in the previous cycle");

  m_setup_then_access :
  assert property (setup |=> access)
  else $error("setup phase not followed by an access phase");

  m_access_stable :
  assert property (access |-> ($stable(paddr) && $stable(pwrite) && (!pwrite || $stable(pwdata))))
  else $error("PADDR, PWRITE or PWDATA changed between setup and access");

  m_access_ends :
  assert property ((access && pready) |=> !penable)
  else $error("PENABLE still high after a completed access phase");

  // Slave rules of the drain engine: no wait state, PREADY only there.
  a_ready_after_setup :
  assert property (pready == setup_q)
  else $error("PREADY not exactly in the cycle after a setup phase");

  a_rdata_in_read_access :
  assert property ((prdata != '0) |-> (access && !pwrite && pready))
  else $error("PRDATA non-zero outside the access phase of a read");

  a_slverr_in_access :
  assert property (pslverr |-> (access && pready))
  else $error("PSLVERR outside the access phase");

endmodule
