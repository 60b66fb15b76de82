// External stop request of the sequencer core (specification, section 17,
// and section 7, "Safe state"): a request while RUNNING stops the program on
// the next edge with the pins safe and the state STOPPED, ABORT in the same
// cycle winning; a request while not running changes nothing.
module elver_ext_stop_chk
  import elver_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ext_stop_i,
    input logic                ctrl_run,
    input logic                ctrl_abort,
    input state_e              ctrl_state,
    input logic                instr_issue,
    input logic                push_valid,
    input logic                push_pair_second,
    input logic   [NUM_CH-1:0] adc_oeb_ch_no,
    input logic                adc_oeb_hk_no,
    input logic                adc_smpclk_o,
    input logic                dac_sdo_o,
    input logic                dac_sck_o,
    input logic                dac_sync_no,
    input logic                dac_cal_en_o,
    input logic                running_o
);

  logic safe_pins;
  assign safe_pins = adc_oeb_hk_no && (&adc_oeb_ch_no) && !adc_smpclk_o && dac_sync_no
      && !dac_sck_o && !dac_sdo_o && !dac_cal_en_o;

  logic is_running;
  assign is_running = (ctrl_state == ST_RUNNING);

  logic stop_request;
  logic stop_alone;
  assign stop_request = ext_stop_i && is_running;
  assign stop_alone   = stop_request && !ctrl_abort;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_ext_stop_safe :
  assert property (stop_request |=> safe_pins)
  else $error("pins not safe on the edge after an external stop while running");

  a_ext_stop_safe_held :
  assert property (stop_request |=> ##1 safe_pins)
  else $error("pins not safe two edges after an external stop while running");

  a_ext_stop_state :
  assert property (stop_alone |=> (ctrl_state == ST_STOPPED) && !running_o)
  else $error("state not STOPPED on the edge after an external stop while running");

  a_ext_stop_abort_wins :
  assert property ((stop_request && ctrl_abort) |=> (ctrl_state == ST_ABORTED))
  else $error("an ABORT in the cycle of an external stop did not win");

  // The request acts as ABORT on the instruction stream: nothing issues in
  // its cycle, and from its edge on only the fine record of a TSTAMP pair
  // whose coarse record was pushed in that cycle.
  a_ext_stop_no_issue :
  assert property (stop_request |-> !instr_issue)
  else $error("instruction issued in the cycle of an external stop");

  a_ext_stop_no_push :
  assert property (stop_request |=> (!push_valid || push_pair_second))
  else $error("record pushed after an external stop");

  // STOPPED is left only by RUN (to RUNNING) or reset.
  a_stopped_only_by_request :
  assert property ((ctrl_state == ST_STOPPED) |-> ($past(
      ctrl_state
  ) == ST_STOPPED) || $past(
      stop_alone
  ))
  else $error("state STOPPED without an external stop request");

  // Not running: no effect (a RUN of the same cycle starts as usual).
  a_ext_stop_idle_no_effect :
  assert property ((ext_stop_i && !is_running && !ctrl_run) |=> $stable(ctrl_state))
  else $error("an external stop while not running changed the state");

  c_ext_stop_running :
  cover property (stop_alone);

  c_ext_stop_with_abort :
  cover property (stop_request && ctrl_abort);

  c_ext_stop_idle :
  cover property (ext_stop_i && !is_running);

endmodule
