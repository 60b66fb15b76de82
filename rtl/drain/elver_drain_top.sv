// AHB burst drain engine, flat ports for use alone: AHB master, APB slave,
// interrupt, the capture FIFO read port and the owner request. Wiring only.
module elver_drain_top
  import elver_pkg::*;
  import elver_drain_pkg::*;
#(
    localparam int unsigned CAP_LEVEL_W = $clog2(CAP_DEPTH) + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // AHB master
    output logic                   ahb_hbusreq_o,
    output logic                   ahb_hlock_o,
    input  logic                   ahb_hgrant_i,
    output logic [            1:0] ahb_htrans_o,
    output logic [            2:0] ahb_hburst_o,
    output logic [            2:0] ahb_hsize_o,
    output logic [           31:0] ahb_haddr_o,
    output logic                   ahb_hwrite_o,
    output logic [           31:0] ahb_hwdata_o,
    output logic [            3:0] ahb_hprot_o,
    input  logic                   ahb_hready_i,
    input  logic [            1:0] ahb_hresp_i,
    // APB slave
    input  logic                   apb_psel_i,
    input  logic                   apb_penable_i,
    input  logic                   apb_pwrite_i,
    input  logic [     APB_AW-1:0] apb_paddr_i,
    input  logic [           31:0] apb_pwdata_i,
    output logic [           31:0] apb_prdata_o,
    output logic                   apb_pready_o,
    output logic                   apb_pslverr_o,
    // interrupt
    output logic                   irq_o,
    // capture FIFO read port
    input  logic                   cap_head_valid_i,
    input  logic [      REC_W-1:0] cap_head_record_i,
    output logic                   cap_take_o,
    output logic                   cap_commit_o,
    output logic                   cap_rewind_o,
    input  logic [CAP_LEVEL_W-1:0] cap_level_i,
    input  logic                   cap_overflow_i,
    input  logic [    COUNT_W-1:0] cap_dropped_count_i,
    input  logic                   cap_flush_i,
    // sequencer state and FIFO owner (1 drain)
    input  logic                   seq_running_i,
    input  logic                   drain_owner_i,
    output logic                   drain_req_o
);

  elver_drain_cfg_if cfg_bus ();
  elver_drain_xfer_if xfer_bus ();

  elver_drain_regs u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg                (cfg_bus.regs),
      .apb_psel_i         (apb_psel_i),
      .apb_penable_i      (apb_penable_i),
      .apb_pwrite_i       (apb_pwrite_i),
      .apb_paddr_i        (apb_paddr_i),
      .apb_pwdata_i       (apb_pwdata_i),
      .apb_prdata_o       (apb_prdata_o),
      .apb_pready_o       (apb_pready_o),
      .apb_pslverr_o      (apb_pslverr_o),
      .irq_o              (irq_o),
      .drain_req_o        (drain_req_o),
      .drain_owner_i      (drain_owner_i),
      .cap_level_i        (cap_level_i),
      .cap_overflow_i     (cap_overflow_i),
      .cap_dropped_count_i(cap_dropped_count_i)
  );

  elver_drain_ctrl u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg              (cfg_bus.ctrl),
      .xfer             (xfer_bus.ctrl),
      .cap_head_valid_i (cap_head_valid_i),
      .cap_head_record_i(cap_head_record_i),
      .cap_take_o       (cap_take_o),
      .cap_commit_o     (cap_commit_o),
      .cap_rewind_o     (cap_rewind_o),
      .cap_level_i      (cap_level_i),
      .cap_flush_i      (cap_flush_i),
      .seq_running_i    (seq_running_i),
      .drain_owner_i    (drain_owner_i)
  );

  elver_drain_ahb u_ahb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .xfer     (xfer_bus.master),
      .hbusreq_o(ahb_hbusreq_o),
      .hlock_o  (ahb_hlock_o),
      .hgrant_i (ahb_hgrant_i),
      .htrans_o (ahb_htrans_o),
      .hburst_o (ahb_hburst_o),
      .hsize_o  (ahb_hsize_o),
      .haddr_o  (ahb_haddr_o),
      .hwrite_o (ahb_hwrite_o),
      .hwdata_o (ahb_hwdata_o),
      .hprot_o  (ahb_hprot_o),
      .hready_i (ahb_hready_i),
      .hresp_i  (ahb_hresp_i)
  );

endmodule
