// elver-seq top level: the SPI slave front end and the sequencer core, with
// flat ports. The capture drain port is unused here: the host owns the FIFO;
// the companion hooks are tied off.
module elver_top
  import elver_pkg::*;
#(
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES,
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV,
    parameter int unsigned FINE_DIV_P = FINE_DIV
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // SPI slave, mode 0
    input  logic                spi_sck_i,
    input  logic                spi_cs_ni,
    input  logic                spi_mosi_i,
    output logic                spi_miso_o,
    output logic                spi_miso_oe_o,
    // trigger
    input  logic                trig_i,
    // ADC bus
    input  logic [SAMPLE_W-1:0] adc_data_i,
    output logic [  NUM_CH-1:0] adc_oeb_ch_no,
    output logic                adc_oeb_hk_no,
    output logic [         1:0] adc_hk_sel_o,
    output logic                adc_smpclk_o,
    // calibration DAC
    output logic                dac_sdo_o,
    output logic                dac_sck_o,
    output logic                dac_sync_no,
    output logic                dac_cal_en_o,
    // status
    output logic                running_o,
    output logic                error_o,
    output logic                fail_o,
    output logic                cap_avail_o
);

  elver_cmd_if cmd_bus ();
  elver_capr_if drain_bus ();
  logic drain_owner;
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

  // No drain engine: its read handshakes stay idle and the host keeps the
  // FIFO; the owner output and the drain-side head are unused.
  assign drain_bus.take = 1'b0;
  assign drain_bus.commit = 1'b0;
  assign drain_bus.rewind = 1'b0;
  assign drain_bus.clear_fifo = 1'b0;
  assign drain_bus.clear_flags = 1'b0;

  // No companion block: no time load and no memory test; the observed push,
  // the time registers and the test read data are unused.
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

  elver_spi_slave u_spi_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (spi_sck_i),
      .spi_cs_ni    (spi_cs_ni),
      .spi_mosi_i   (spi_mosi_i),
      .spi_miso_o   (spi_miso_o),
      .spi_miso_oe_o(spi_miso_oe_o),
      .cmd          (cmd_bus.front)
  );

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
      .drain_req_i  (1'b0),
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
      .ext_stop_i   (1'b0),
      .tload        (tload_bus.tbase),
      .mtest_prog   (mtest_prog_bus.ram),
      .mtest_cap    (mtest_cap_bus.ram)
  );

endmodule
