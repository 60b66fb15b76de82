// Formal harness: sequential equivalence of a one-line mutant of the drain
// engine's AHB master (module elver_drain_ahb_mut, written at run time from
// elver_drain_ahb.sv) with the master, inside the AHB master proof's harness:
// the same free slave and arbiter, its assumptions, its proven invariants.
module elver_drain_ahb_mut_fv
  import elver_drain_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              hgrant,
    input logic              hready,
    input logic [       1:0] hresp,
    input logic              start_req,
    input logic [WORD_W-1:0] start_addr,
    input logic [FILL_W-1:0] start_fill,
    input logic [WORD_W-1:0] beat_data
);

  elver_drain_ahb_fv u_fv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .hgrant    (hgrant),
      .hready    (hready),
      .hresp     (hresp),
      .start_req (start_req),
      .start_addr(start_addr),
      .start_fill(start_fill),
      .beat_data (beat_data)
  );

  elver_drain_xfer_if mut_xfer ();
  assign mut_xfer.start      = u_fv.xfer_bus.start;
  assign mut_xfer.start_addr = u_fv.xfer_bus.start_addr;
  assign mut_xfer.beats      = u_fv.xfer_bus.beats;
  assign mut_xfer.singles    = u_fv.xfer_bus.singles;
  assign mut_xfer.beat_data  = u_fv.xfer_bus.beat_data;

  logic              hbusreq;
  logic              hlock;
  logic [       1:0] htrans;
  logic [       2:0] hburst;
  logic [       2:0] hsize;
  logic [WORD_W-1:0] haddr;
  logic              hwrite;
  logic [WORD_W-1:0] hwdata;
  logic [       3:0] hprot;

  elver_drain_ahb_mut u_mut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .xfer     (mut_xfer.master),
      .hbusreq_o(hbusreq),
      .hlock_o  (hlock),
      .hgrant_i (hgrant),
      .htrans_o (htrans),
      .hburst_o (hburst),
      .hsize_o  (hsize),
      .haddr_o  (haddr),
      .hwrite_o (hwrite),
      .hwdata_o (hwdata),
      .hprot_o  (hprot),
      .hready_i (hready),
      .hresp_i  (hresp)
  );

  always_comb begin
    if (!u_fv.first_cycle_q && rst_ni) begin
      // Every output of the mutant equals the master's, and so does every
      // register (which makes the proof inductive).
      a_same_outputs :
      assert ((hbusreq == u_fv.hbusreq) && (hlock == u_fv.hlock) && (htrans == u_fv.htrans)
          && (hburst == u_fv.hburst) && (hsize == u_fv.hsize) && (haddr == u_fv.haddr)
          && (hwrite == u_fv.hwrite) && (hwdata == u_fv.hwdata) && (hprot == u_fv.hprot)
          && (mut_xfer.rd_beat == u_fv.xfer_bus.rd_beat) && (mut_xfer.done == u_fv.xfer_bus.done)
          && (mut_xfer.fail == u_fv.xfer_bus.fail)
          && (mut_xfer.fail_addr == u_fv.xfer_bus.fail_addr));
      a_same_state :
      assert ((u_mut.addr_beat_q == u_fv.u_ahb.addr_beat_q)
            && (u_mut.base_addr_q == u_fv.u_ahb.base_addr_q)
            && (u_mut.data_addr_q == u_fv.u_ahb.data_addr_q)
            && (u_mut.data_beat_q == u_fv.u_ahb.data_beat_q)
            && (u_mut.data_valid_q == u_fv.u_ahb.data_valid_q)
            && (u_mut.haddr_q == u_fv.u_ahb.haddr_q)
            && (u_mut.hburst_q == u_fv.u_ahb.hburst_q)
            && (u_mut.hbusreq_q == u_fv.u_ahb.hbusreq_q)
            && (u_mut.hlock_q == u_fv.u_ahb.hlock_q)
            && (u_mut.htrans_q == u_fv.u_ahb.htrans_q)
            && (u_mut.hwdata_q == u_fv.u_ahb.hwdata_q)
            && (u_mut.last_beat_q == u_fv.u_ahb.last_beat_q)
            && (u_mut.next_beat_q == u_fv.u_ahb.next_beat_q)
            && (u_mut.singles_q == u_fv.u_ahb.singles_q)
            && (u_mut.state_q == u_fv.u_ahb.state_q)
            && (u_mut.hsize_q == u_fv.u_ahb.hsize_q)
            && (u_mut.hprot_q == u_fv.u_ahb.hprot_q)
            && (u_mut.hwrite_q == u_fv.u_ahb.hwrite_q));
    end
  end

endmodule
