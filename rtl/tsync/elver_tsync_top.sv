// External time-sync input, flat ports for use alone: sync pulse pin, APB
// slave, the core's time-load port, interrupt and desync pin. Wiring only.
module elver_tsync_top
  import elver_pkg::*;
  import elver_tsync_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = FINE_DIV,
    parameter int unsigned NB_SECOND_DESYNC_P = 60
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                sync_i,
    // APB slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [  APB_AW-1:0] apb_paddr_i,
    input  logic [  WORD_W-1:0] apb_pwdata_i,
    output logic [  WORD_W-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,
    // time-load port of the core
    output logic                tload_load_o,
    output logic [COARSE_W-1:0] tload_coarse_o,
    output logic [  FINE_W-1:0] tload_fine_o,
    input  logic [COARSE_W-1:0] time_coarse_i,
    input  logic [  FINE_W-1:0] time_fine_i,
    input  logic [ PRESC_W-1:0] time_presc_i,
    input  logic                time_host_load_i,
    // interrupt and desynchronized status
    output logic                irq_o,
    output logic                desync_o
);

  elver_tsync_cfg_if cfg_bus ();
  elver_tload_if tload_bus ();

  elver_tsync_filter u_filter (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .sync_i(sync_i),
      .cfg   (cfg_bus.filter)
  );

  elver_tsync_ctrl #(
      .FINE_DIV_P        (FINE_DIV_P),
      .NB_SECOND_DESYNC_P(NB_SECOND_DESYNC_P)
  ) u_ctrl (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cfg     (cfg_bus.ctrl),
      .tload   (tload_bus.ctrl),
      .desync_o(desync_o)
  );

  elver_tsync_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg          (cfg_bus.regs),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o        (irq_o)
  );

  assign tload_load_o = tload_bus.load;
  assign tload_coarse_o = tload_bus.load_coarse;
  assign tload_fine_o = tload_bus.load_fine;
  assign tload_bus.coarse = time_coarse_i;
  assign tload_bus.fine = time_fine_i;
  assign tload_bus.presc = time_presc_i;
  assign tload_bus.host_load = time_host_load_i;

endmodule
