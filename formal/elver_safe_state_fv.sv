// Formal harness: reset and ABORT bring the front-end pins to the safe state,
// around the units that drive them (exec, ADC port, DAC serializer), with
// every other input unconstrained.
module elver_safe_state_fv
  import elver_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  trig_i,
    input logic                  instr_valid,
    input instr_t                instr_word,
    input logic                  ctrl_run,
    input logic                  ctrl_abort,
    input logic                  ctrl_clear_flags,
    input logic   [COARSE_W-1:0] time_coarse,
    input logic   [  FINE_W-1:0] time_fine,
    input logic   [ PRESC_W-1:0] time_presc,
    input logic   [SAMPLE_W-1:0] adc_data_i
);

  logic [NUM_CH-1:0] adc_oeb_ch_no;
  logic              adc_oeb_hk_no;
  logic [       1:0] adc_hk_sel_o;
  logic              adc_smpclk_o;
  logic              dac_sdo_o;
  logic              dac_sck_o;
  logic              dac_sync_no;
  logic              dac_cal_en_o;
  logic              running_o;
  logic              error_o;
  logic              fail_o;

  elver_instr_if instr_bus ();
  elver_ctrl_if ctrl_bus ();
  elver_adc_if adc_bus ();
  elver_dac_if dac_bus ();
  elver_time_if time_bus ();
  elver_push_if push_bus ();

  assign instr_bus.valid      = instr_valid;
  assign instr_bus.instr      = instr_word;
  assign ctrl_bus.run         = ctrl_run;
  assign ctrl_bus.abort       = ctrl_abort;
  assign ctrl_bus.clear_flags = ctrl_clear_flags;
  assign time_bus.coarse      = time_coarse;
  assign time_bus.fine        = time_fine;
  assign time_bus.presc       = time_presc;
  assign time_bus.load        = 1'b0;
  assign time_bus.load_coarse = '0;
  assign time_bus.load_fine   = '0;
  // No time-load port and no memory test here.
  assign time_bus.port_loaded = 1'b0;

  // Outputs that no property here reads; the instances stay complete.
  logic unused_outputs;
  assign unused_outputs = ^{adc_hk_sel_o, error_o, fail_o, time_bus.load, time_bus.load_coarse,
      time_bus.load_fine, instr_bus.issue, instr_bus.flush, push_bus.push, push_bus.pair_first,
      push_bus.pair_second, push_bus.tag, push_bus.payload, ctrl_bus.run_ok, ctrl_bus.err_code,
      ctrl_bus.err_pc, ctrl_bus.fail_flag, ctrl_bus.late_flag, ctrl_bus.trig_timeout_flag,
      ctrl_bus.fail_count, ctrl_bus.first_fail_valid, ctrl_bus.first_fail_pc, dac_bus.busy,
      ctrl_bus.mem_test};

  elver_seq_exec u_seq_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .ext_stop_i  (1'b0),
      .mem_test_i  (1'b0),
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

  elver_adc_port u_adc_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .adc          (adc_bus.port),
      .adc_data_i   (adc_data_i),
      .adc_oeb_ch_no(adc_oeb_ch_no),
      .adc_oeb_hk_no(adc_oeb_hk_no),
      .adc_hk_sel_o (adc_hk_sel_o),
      .adc_smpclk_o (adc_smpclk_o)
  );

  elver_dac_ser u_dac_ser (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dac        (dac_bus.ser),
      .dac_sdo_o  (dac_sdo_o),
      .dac_sck_o  (dac_sck_o),
      .dac_sync_no(dac_sync_no)
  );

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // History for the properties over time: reset sampled low on the last
  // edge, and ABORT while running one and two cycles ago.
  logic reset_seen_q;
  logic abort_seen_q;
  logic abort_seen_2q;
  logic abort_dac_q;
  logic abort_oe_q;
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
    reset_seen_q <= !rst_ni;
    abort_seen_q <= rst_ni && ctrl_abort && (ctrl_bus.state == ST_RUNNING);
    abort_seen_2q <= abort_seen_q;
    abort_dac_q <= rst_ni && ctrl_abort && (ctrl_bus.state == ST_RUNNING) && !dac_sync_no;
    abort_oe_q    <= rst_ni && ctrl_abort && (ctrl_bus.state == ST_RUNNING)
        && !(adc_oeb_hk_no && (&adc_oeb_ch_no));
  end

  logic safe_pins;
  assign safe_pins = adc_oeb_hk_no && (&adc_oeb_ch_no) && !adc_smpclk_o && dac_sync_no
      && !dac_sck_o && !dac_sdo_o && !dac_cal_en_o;

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      // The two properties of the specification's section 7.
      a_reset_safe : assert (!reset_seen_q || safe_pins);
      a_abort_safe : assert (!abort_seen_q || (safe_pins && (ctrl_bus.state == ST_ABORTED)));
      a_abort_safe_held : assert (!abort_seen_2q || safe_pins);
      // Invariants from the pin table and section 7 that make the
      // properties inductive: running_o is the RUNNING state, and a stopped
      // sequencer keeps the pins safe.
      a_running_state : assert (running_o == (ctrl_bus.state == ST_RUNNING));
      a_stopped_safe : assert ((ctrl_bus.state == ST_RUNNING) || safe_pins);
      // Reachability of the antecedents, for the cover task.
      c_abort_running : cover (abort_seen_q);
      c_abort_mid_dac : cover (abort_dac_q);
      c_abort_oe_low : cover (abort_oe_q);
      c_halt_done : cover (ctrl_bus.state == ST_DONE);
    end
  end

endmodule
