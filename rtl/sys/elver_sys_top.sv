// elver-seq system top: the sequencer core with its companion blocks and
// flat ports: the SPI and JTAG front ends on the command port through the
// command-port arbiter, the AHB burst drain engine on the capture drain port
// and owner switch, and the APB address decoder in front of the register
// slaves. Wiring only.
module elver_sys_top
  import elver_pkg::*;
  import elver_drain_pkg::*;
  import elver_sys_pkg::*;
#(
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES,
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV,
    parameter int unsigned FINE_DIV_P = FINE_DIV,
    parameter logic [elver_jtag_pkg::IDCODE_W-1:0] JTAG_IDCODE_P = elver_jtag_pkg::IDCODE_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // SPI slave, mode 0
    input  logic                  spi_sck_i,
    input  logic                  spi_cs_ni,
    input  logic                  spi_mosi_i,
    output logic                  spi_miso_o,
    output logic                  spi_miso_oe_o,
    // JTAG TAP
    input  logic                  jtag_tck_i,
    input  logic                  jtag_tms_i,
    input  logic                  jtag_tdi_i,
    input  logic                  jtag_trst_ni,
    output logic                  jtag_tdo_o,
    output logic                  jtag_tdo_oe_o,
    // trigger
    input  logic                  trig_i,
    // ADC bus
    input  logic [  SAMPLE_W-1:0] adc_data_i,
    output logic [    NUM_CH-1:0] adc_oeb_ch_no,
    output logic                  adc_oeb_hk_no,
    output logic [           1:0] adc_hk_sel_o,
    output logic                  adc_smpclk_o,
    // calibration DAC
    output logic                  dac_sdo_o,
    output logic                  dac_sck_o,
    output logic                  dac_sync_no,
    output logic                  dac_cal_en_o,
    // status
    output logic                  running_o,
    output logic                  error_o,
    output logic                  fail_o,
    output logic                  cap_avail_o,
    // drain engine AHB master
    output logic                  ahb_hbusreq_o,
    output logic                  ahb_hlock_o,
    input  logic                  ahb_hgrant_i,
    output logic [           1:0] ahb_htrans_o,
    output logic [           2:0] ahb_hburst_o,
    output logic [           2:0] ahb_hsize_o,
    output logic [          31:0] ahb_haddr_o,
    output logic                  ahb_hwrite_o,
    output logic [          31:0] ahb_hwdata_o,
    output logic [           3:0] ahb_hprot_o,
    input  logic                  ahb_hready_i,
    input  logic [           1:0] ahb_hresp_i,
    // system APB slave: the companions' register regions
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [SYS_APB_AW-1:0] apb_paddr_i,
    input  logic [          31:0] apb_pwdata_i,
    output logic [          31:0] apb_prdata_o,
    output logic                  apb_pready_o,
    output logic                  apb_pslverr_o,
    // drain engine interrupt
    output logic                  irq_o
);

  // ---------------------------------------------------------------------
  // Command port. The SPI slave and the JTAG TAP share the core's command
  // port through the command-port arbiter: one frame at a time, a frame
  // started on the other transport meanwhile is refused.
  // ---------------------------------------------------------------------
  elver_cmd_if cmd_bus ();
  elver_cmd_if spi_cmd_bus ();
  elver_cmd_if jtag_cmd_bus ();
  // ABORT command byte of a frame the arbiter refused (system page, 3).
  logic cross_abort;

  elver_spi_slave u_spi_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (spi_sck_i),
      .spi_cs_ni    (spi_cs_ni),
      .spi_mosi_i   (spi_mosi_i),
      .spi_miso_o   (spi_miso_o),
      .spi_miso_oe_o(spi_miso_oe_o),
      .cmd          (spi_cmd_bus.front)
  );

  elver_jtag_tap #(
      .IDCODE_P(JTAG_IDCODE_P)
  ) u_jtag_tap (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .jtag_tck_i   (jtag_tck_i),
      .jtag_tms_i   (jtag_tms_i),
      .jtag_tdi_i   (jtag_tdi_i),
      .jtag_trst_ni (jtag_trst_ni),
      .jtag_tdo_o   (jtag_tdo_o),
      .jtag_tdo_oe_o(jtag_tdo_oe_o),
      .cmd          (jtag_cmd_bus.front)
  );

  elver_cmd_arb u_cmd_arb (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .spi   (spi_cmd_bus.host),
      .jtag  (jtag_cmd_bus.host),
      .core   (cmd_bus.front),
      .abort_o(cross_abort)
  );

  // ---------------------------------------------------------------------
  // Capture drain port: the drain engine reads the FIFO through the core's
  // owner switch; only the host controller clears the FIFO.
  // ---------------------------------------------------------------------
  elver_capr_if drain_bus ();
  logic drain_req;
  logic drain_owner;
  logic [WORD_W-1:0] drain_prdata;
  logic drain_pready;
  logic drain_pslverr;

  // ---------------------------------------------------------------------
  // APB address map (system page, section 5): the drain engine in region 0;
  // the HK monitor, the time sync and the memory BIST (regions 1 to 3) are
  // not attached yet, and the decoder answers their accesses with PSLVERR.
  // ---------------------------------------------------------------------
  localparam int unsigned DRAIN_SLAVE = int'(REGION_DRAIN);
  localparam logic [APB_SLAVES-1:0] REGIONS_ATTACHED = APB_SLAVES'(1) << DRAIN_SLAVE;

  logic [APB_SLAVES-1:0]             region_psel;
  logic                              region_penable;
  logic                              region_pwrite;
  logic [ REGION_AW-1:0]             region_paddr;
  logic [    WORD_W-1:0]             region_pwdata;
  logic [APB_SLAVES-1:0][WORD_W-1:0] region_prdata;
  logic [APB_SLAVES-1:0]             region_pready;
  logic [APB_SLAVES-1:0]             region_pslverr;

  // Regions with no slave answer nothing; the decoder ignores them.
  always_comb begin
    region_prdata = '0;
    region_pready = '0;
    region_pslverr = '0;
    region_prdata[DRAIN_SLAVE] = drain_prdata;
    region_pready[DRAIN_SLAVE] = drain_pready;
    region_pslverr[DRAIN_SLAVE] = drain_pslverr;
  end

  elver_apb_dec #(
      .REGION_PRESENT_P(REGIONS_ATTACHED)
  ) u_apb_dec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .slv_psel_o   (region_psel),
      .slv_penable_o(region_penable),
      .slv_pwrite_o (region_pwrite),
      .slv_paddr_o  (region_paddr),
      .slv_pwdata_o (region_pwdata),
      .slv_prdata_i (region_prdata),
      .slv_pready_i (region_pready),
      .slv_pslverr_i(region_pslverr)
  );

  assign drain_bus.clear_fifo  = 1'b0;
  assign drain_bus.clear_flags = 1'b0;

  // ---------------------------------------------------------------------
  // Core hooks (system page, section 6). The HK limit monitor, the time
  // sync and the memory BIST are not attached yet: the push observation is
  // unread, no time load and no memory test. The external stop request is
  // the OR of the arbiter's cross-transport ABORT and the HK monitor's
  // stop-on-alarm, which stays low until the monitor is attached.
  // ---------------------------------------------------------------------
  elver_push_if push_obs_bus ();
  elver_tload_if tload_bus ();
  elver_mtest_if #(
      .AW(PROG_AW),
      .DW(PROG_PHYS_W)
  ) mtest_prog_bus ();
  elver_mtest_if #(
      .AW(CAP_AW),
      .DW(CAP_PHYS_W)
  ) mtest_cap_bus ();
  logic ext_stop;
  logic hk_stop;

  assign hk_stop = 1'b0;
  assign ext_stop = cross_abort | hk_stop;
  assign tload_bus.load = 1'b0;
  assign tload_bus.load_coarse = '0;
  assign tload_bus.load_fine = '0;
  assign mtest_prog_bus.test_mode = 1'b0;
  assign mtest_prog_bus.we = 1'b0;
  assign mtest_prog_bus.waddr = '0;
  assign mtest_prog_bus.wdata = '0;
  assign mtest_prog_bus.raddr = '0;
  assign mtest_cap_bus.test_mode = 1'b0;
  assign mtest_cap_bus.we = 1'b0;
  assign mtest_cap_bus.waddr = '0;
  assign mtest_cap_bus.wdata = '0;
  assign mtest_cap_bus.raddr = '0;

  elver_core #(
      .CONV_CYCLES_P  (CONV_CYCLES_P),
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P),
      .DAC_DIV_P      (DAC_DIV_P),
      .FINE_DIV_P     (FINE_DIV_P)
  ) u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd          (cmd_bus.host),
      .drain        (drain_bus.fifo),
      .drain_req_i  (drain_req),
      .drain_owner_o(drain_owner),
      .trig_i       (trig_i),
      .adc_data_i   (adc_data_i),
      .adc_oeb_ch_no(adc_oeb_ch_no),
      .adc_oeb_hk_no(adc_oeb_hk_no),
      .adc_hk_sel_o (adc_hk_sel_o),
      .adc_smpclk_o (adc_smpclk_o),
      .dac_sdo_o    (dac_sdo_o),
      .dac_sck_o    (dac_sck_o),
      .dac_sync_no  (dac_sync_no),
      .dac_cal_en_o (dac_cal_en_o),
      .running_o    (running_o),
      .error_o      (error_o),
      .fail_o       (fail_o),
      .cap_avail_o  (cap_avail_o),
      .push_obs     (push_obs_bus.src),
      .ext_stop_i   (ext_stop),
      .tload        (tload_bus.tbase),
      .mtest_prog   (mtest_prog_bus.ram),
      .mtest_cap    (mtest_cap_bus.ram)
  );

  elver_drain_top u_drain (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .ahb_hbusreq_o      (ahb_hbusreq_o),
      .ahb_hlock_o        (ahb_hlock_o),
      .ahb_hgrant_i       (ahb_hgrant_i),
      .ahb_htrans_o       (ahb_htrans_o),
      .ahb_hburst_o       (ahb_hburst_o),
      .ahb_hsize_o        (ahb_hsize_o),
      .ahb_haddr_o        (ahb_haddr_o),
      .ahb_hwrite_o       (ahb_hwrite_o),
      .ahb_hwdata_o       (ahb_hwdata_o),
      .ahb_hprot_o        (ahb_hprot_o),
      .ahb_hready_i       (ahb_hready_i),
      .ahb_hresp_i        (ahb_hresp_i),
      .apb_psel_i         (region_psel[DRAIN_SLAVE]),
      .apb_penable_i      (region_penable),
      .apb_pwrite_i       (region_pwrite),
      .apb_paddr_i        (region_paddr),
      .apb_pwdata_i       (region_pwdata),
      .apb_prdata_o       (drain_prdata),
      .apb_pready_o       (drain_pready),
      .apb_pslverr_o      (drain_pslverr),
      .irq_o              (irq_o),
      .cap_head_valid_i   (drain_bus.head_valid),
      .cap_head_record_i  (drain_bus.head_record),
      .cap_take_o         (drain_bus.take),
      .cap_commit_o       (drain_bus.commit),
      .cap_rewind_o       (drain_bus.rewind),
      .cap_level_i        (drain_bus.level),
      .cap_overflow_i     (drain_bus.overflow),
      .cap_dropped_count_i(drain_bus.dropped_count),
      .cap_flush_i        (drain_bus.flush),
      .seq_running_i      (running_o),
      .drain_owner_i      (drain_owner),
      .drain_req_o        (drain_req)
  );

endmodule
