// The design under test of tb_sys: every pin of elver_sys_top and its one
// instance. A port added to the system top is added here only: its input
// tied off below (or driven by a scenario group), its output declared.

  // --------------------------------------------------------- front ends
  logic        rst_n;
  logic        spi_miso_oe;
  logic        tck;
  logic        tms;
  logic        tdi;
  logic        trst_n;
  logic        tdo;
  logic        tdo_oe;
  logic        trig;
  logic [13:0] adc_data;
  // --------------------------------------------------- sequencer pins
  logic [ 7:0] adc_oeb_ch_n;
  logic        adc_oeb_hk_n;
  logic [ 1:0] adc_hk_sel;
  logic        adc_smpclk;
  logic        dac_sdo;
  logic        dac_sck;
  logic        dac_sync_n;
  logic        dac_cal_en;
  logic        running;
  logic        error_pin;
  logic        fail_pin;
  logic        cap_avail;
  // ------------------------------------------------- AHB master, APB
  logic        ahb_hbusreq;
  logic        ahb_hlock;
  logic        ahb_hgrant;
  logic [ 1:0] ahb_htrans;
  logic [ 2:0] ahb_hburst;
  logic [ 2:0] ahb_hsize;
  logic [31:0] ahb_haddr;
  logic        ahb_hwrite;
  logic [31:0] ahb_hwdata;
  logic [ 3:0] ahb_hprot;
  logic        ahb_hready;
  logic [ 1:0] ahb_hresp;
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  // The system APB address (system page, section 5): 16 bits; a narrower
  // port of the design takes its low bits.
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;
  // ------------------------------------ HK monitor, time sync, memory BIST
  logic        hk_alarm;
  logic        hk_irq;
  // The time-sync pulse: low unless a scenario group drives it.
  logic        sync_pin = 1'b0;
  logic        tsync_irq;
  logic        tsync_desync;
  logic        bist_irq;

  elver_sys_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .spi_sck_i    (u_spi.sck),
      .spi_cs_ni    (u_spi.cs_n),
      .spi_mosi_i   (u_spi.mosi),
      .spi_miso_o   (u_spi.miso),
      .spi_miso_oe_o(spi_miso_oe),
      .jtag_tck_i   (tck),
      .jtag_tms_i   (tms),
      .jtag_tdi_i   (tdi),
      .jtag_trst_ni (trst_n),
      .jtag_tdo_o   (tdo),
      .jtag_tdo_oe_o(tdo_oe),
      .trig_i       (trig),
      .adc_data_i   (adc_data),
      .adc_oeb_ch_no(adc_oeb_ch_n),
      .adc_oeb_hk_no(adc_oeb_hk_n),
      .adc_hk_sel_o (adc_hk_sel),
      .adc_smpclk_o (adc_smpclk),
      .dac_sdo_o    (dac_sdo),
      .dac_sck_o    (dac_sck),
      .dac_sync_no  (dac_sync_n),
      .dac_cal_en_o (dac_cal_en),
      .running_o    (running),
      .error_o      (error_pin),
      .fail_o       (fail_pin),
      .cap_avail_o  (cap_avail),
      .ahb_hbusreq_o(ahb_hbusreq),
      .ahb_hlock_o  (ahb_hlock),
      .ahb_hgrant_i (ahb_hgrant),
      .ahb_htrans_o (ahb_htrans),
      .ahb_hburst_o (ahb_hburst),
      .ahb_hsize_o  (ahb_hsize),
      .ahb_haddr_o  (ahb_haddr),
      .ahb_hwrite_o (ahb_hwrite),
      .ahb_hwdata_o (ahb_hwdata),
      .ahb_hprot_o  (ahb_hprot),
      .ahb_hready_i (ahb_hready),
      .ahb_hresp_i  (ahb_hresp),
      .apb_psel_i   (apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i (apb_pwrite),
      .apb_paddr_i  (apb_paddr),
      .apb_pwdata_i (apb_pwdata),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o        (irq),
      .hk_alarm_o   (hk_alarm),
      .hk_irq_o     (hk_irq),
      .sync_i       (sync_pin),
      .tsync_irq_o  (tsync_irq),
      .tsync_desync_o(tsync_desync),
      .bist_irq_o   (bist_irq)
  );

  // The core hooks of the design as the model takes them (sequencer
  // specification, section 17), in the cycle before each edge. The
  // cross-transport ABORT part of the external stop request is predicted by
  // the bench's arbiter reference; the rest is read from the system top's
  // hook wiring, where a companion block drives it (tied off until then). A
  // scenario group checks those drives against its own reference.
  logic        hook_stop;
  logic        hook_tload;
  logic [31:0] hook_tload_coarse;
  logic [15:0] hook_tload_fine;
  logic        hook_mem_test;
  assign hook_stop = u_dut.hk_stop;
  assign hook_tload = u_dut.tload_bus.load;
  assign hook_tload_coarse = u_dut.tload_bus.load_coarse;
  assign hook_tload_fine = u_dut.tload_bus.load_fine;
  assign hook_mem_test = u_dut.mtest_prog_bus.test_mode || u_dut.mtest_cap_bus.test_mode;
