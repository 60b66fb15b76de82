// elver-seq top level: flat ports, unit instances and interface wiring only.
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
  elver_prog_if prog_bus ();
  elver_ctrl_if ctrl_bus ();
  elver_instr_if instr_bus ();
  elver_adc_if adc_bus ();
  elver_dac_if dac_bus ();
  elver_time_if time_bus ();
  elver_push_if push_bus ();
  elver_capr_if capr_bus ();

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

  elver_host_ctrl u_host_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (cmd_bus.host),
      .prog  (prog_bus.host),
      .ctrl  (ctrl_bus.host),
      .tbase (time_bus.host),
      .capr  (capr_bus.reader)
  );

  // The DACW reserved-bit check depends on the frame length.
  elver_seq_fetch #(
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P)
  ) u_seq_fetch (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .prog  (prog_bus.mem),
      .instr (instr_bus.fetch)
  );

  elver_seq_exec #(
      .CONV_CYCLES_P  (CONV_CYCLES_P),
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P),
      .DAC_DIV_P      (DAC_DIV_P)
  ) u_seq_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .instr       (instr_bus.exec),
      .ctrl        (ctrl_bus.core),
      .adc         (adc_bus.ctrl),
      .dac         (dac_bus.ctrl),
      .tbase       (time_bus.user),
      .push        (push_bus.src),
      .running_o   (running_o),
      .error_o     (error_o),
      .fail_o      (fail_o),
      .dac_cal_en_o(dac_cal_en_o)
  );

  elver_adc_port #(
      .CONV_CYCLES_P(CONV_CYCLES_P)
  ) u_adc_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .adc          (adc_bus.port),
      .adc_data_i   (adc_data_i),
      .adc_oeb_ch_no(adc_oeb_ch_no),
      .adc_oeb_hk_no(adc_oeb_hk_no),
      .adc_hk_sel_o (adc_hk_sel_o),
      .adc_smpclk_o (adc_smpclk_o)
  );

  elver_dac_ser #(
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P),
      .DAC_DIV_P      (DAC_DIV_P)
  ) u_dac_ser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dac        (dac_bus.ser),
      .dac_sdo_o  (dac_sdo_o),
      .dac_sck_o  (dac_sck_o),
      .dac_sync_no(dac_sync_no)
  );

  elver_timebase #(
      .FINE_DIV_P(FINE_DIV_P)
  ) u_timebase (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tbase (time_bus.src)
  );

  elver_cap_fifo u_cap_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push       (push_bus.sink),
      .capr       (capr_bus.fifo),
      .cap_avail_o(cap_avail_o)
  );

endmodule
