// elver-seq core: every sequencer unit but the transport front end. The
// command byte port, the capture drain read port and the companion hooks
// (push observation, external stop, time load, memory test) are interface
// ports; elver_top and the system top instantiate it. Wiring only.
module elver_core
  import elver_pkg::*;
#(
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES,
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV,
    parameter int unsigned FINE_DIV_P = FINE_DIV
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // host command byte port, driven by a transport front end
           elver_cmd_if.host                   cmd,
    // capture drain read port and its owner request (0 host, 1 drain)
           elver_capr_if.fifo                  drain,
    input  logic                               drain_req_i,
    output logic                               drain_owner_o,
    // trigger
    input  logic                               trig_i,
    // ADC bus
    input  logic                [SAMPLE_W-1:0] adc_data_i,
    output logic                [  NUM_CH-1:0] adc_oeb_ch_no,
    output logic                               adc_oeb_hk_no,
    output logic                [         1:0] adc_hk_sel_o,
    output logic                               adc_smpclk_o,
    // calibration DAC
    output logic                               dac_sdo_o,
    output logic                               dac_sck_o,
    output logic                               dac_sync_no,
    output logic                               dac_cal_en_o,
    // status
    output logic                               running_o,
    output logic                               error_o,
    output logic                               fail_o,
    output logic                               cap_avail_o,
    // companion hooks (specification, section 17)
           elver_push_if.src                   push_obs,
    input  logic                               ext_stop_i,
           elver_tload_if.tbase                tload,
           elver_mtest_if.ram                  mtest_prog,
           elver_mtest_if.ram                  mtest_cap
);

  elver_prog_if prog_bus ();
  elver_ctrl_if ctrl_bus ();
  elver_instr_if instr_bus ();
  elver_adc_if adc_bus ();
  elver_dac_if dac_bus ();
  elver_time_if time_bus ();
  elver_push_if push_bus ();
  // FIFO side of the owner switch, and the host streamer's side.
  elver_capr_if capr_bus ();
  elver_capr_if host_capr_bus ();
  // Memory test of either memory: the rules of both memories' owners and
  // the host's refusals follow it.
  logic mem_test;

  assign mem_test = mtest_prog.test_mode | mtest_cap.test_mode;

  // The observation port is a copy of exec's push: an observer can neither
  // stall nor alter it.
  assign push_obs.push = push_bus.push;
  assign push_obs.pair_first = push_bus.pair_first;
  assign push_obs.pair_second = push_bus.pair_second;
  assign push_obs.tag = push_bus.tag;
  assign push_obs.payload = push_bus.payload;

  elver_host_ctrl u_host_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (cmd),
      .prog  (prog_bus.host),
      .ctrl  (ctrl_bus.host),
      .tbase (time_bus.host),
      .capr  (host_capr_bus.reader)
  );

  elver_capr_switch u_capr_switch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .drain_req_i  (drain_req_i),
      .drain_owner_o(drain_owner_o),
      .fifo         (capr_bus.reader),
      .host         (host_capr_bus.fifo),
      .drain        (drain)
  );

  // The DACW reserved-bit check depends on the frame length.
  elver_seq_fetch #(
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P)
  ) u_seq_fetch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prog      (prog_bus.mem),
      .instr     (instr_bus.fetch),
      .mtest     (mtest_prog),
      .mem_test_i(mem_test)
  );

  elver_seq_exec #(
      .CONV_CYCLES_P  (CONV_CYCLES_P),
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P),
      .DAC_DIV_P      (DAC_DIV_P)
  ) u_seq_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .ext_stop_i  (ext_stop_i),
      .mem_test_i  (mem_test),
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
      .tbase (time_bus.src),
      .tload (tload)
  );

  elver_cap_fifo u_cap_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push       (push_bus.sink),
      .capr       (capr_bus.fifo),
      .cap_avail_o(cap_avail_o),
      .mtest      (mtest_cap),
      .mem_test_i (mem_test)
  );

endmodule
