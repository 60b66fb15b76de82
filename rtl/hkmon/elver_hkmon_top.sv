// Housekeeping limit monitor, flat ports for use alone: the push observation
// port of the core, the APB slave, the alarm, interrupt and stop outputs.
// Wiring only.
module elver_hkmon_top
  import elver_pkg::*;
  import elver_hkmon_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // push observation port of the core
    input  logic                 obs_push_i,
    input  logic                 obs_pair_first_i,
    input  logic                 obs_pair_second_i,
    input  logic [    TAG_W-1:0] obs_tag_i,
    input  logic [PAYLOAD_W-1:0] obs_payload_i,
    // APB slave
    input  logic                 apb_psel_i,
    input  logic                 apb_penable_i,
    input  logic                 apb_pwrite_i,
    input  logic [   APB_AW-1:0] apb_paddr_i,
    input  logic [   WORD_W-1:0] apb_pwdata_i,
    output logic [   WORD_W-1:0] apb_prdata_o,
    output logic                 apb_pready_o,
    output logic                 apb_pslverr_o,
    // alarm, interrupt and stop request
    output logic                 alarm_o,
    output logic                 irq_o,
    output logic                 stop_o
);

  elver_push_if obs_bus ();
  elver_hkmon_cfg_if cfg_bus ();

  assign obs_bus.push = obs_push_i;
  assign obs_bus.pair_first = obs_pair_first_i;
  assign obs_bus.pair_second = obs_pair_second_i;
  assign obs_bus.tag = obs_tag_i;
  assign obs_bus.payload = obs_payload_i;

  elver_hkmon_eval u_eval (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .obs   (obs_bus.sink),
      .cfg   (cfg_bus.eval)
  );

  elver_hkmon_regs u_regs (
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
      .alarm_o      (alarm_o),
      .irq_o        (irq_o),
      .stop_o       (stop_o)
  );

endmodule
