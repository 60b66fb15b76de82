// Time-sync checker: the time-load request is a one-cycle pulse in the cycle
// after an accepted pulse with no host load, fine always 0, the coarse value
// held between loads, one event a cycle, and the desync pin rules (time-sync
// page, sections 4 to 8). Bound into elver_tsync_top; reads its control port.
module elver_tsync_chk
  import elver_pkg::*;
  import elver_tsync_pkg::*;
#(
    parameter int unsigned NB_SECOND_DESYNC_P = 60
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     tload_load,
    input logic      [COARSE_W-1:0] tload_coarse,
    input logic      [  FINE_W-1:0] tload_fine,
    input logic                     time_host_load,
    input logic                     desync_o,
    input logic                     det,
    input ts_state_e                state,
    input logic                     accept,
    input logic                     reject,
    input logic                     miss,
    input logic                     desync_ev,
    input logic      [DESYNC_W-1:0] desync_cnt
);

  localparam logic [DESYNC_W-1:0] DESYNC_LIMIT = DESYNC_W'(NB_SECOND_DESYNC_P);

  // History of the last cycle; valid_q marks a cycle whose last edge was not
  // a reset edge.
  logic                valid_q;
  logic                load_due_q;
  logic                accept_q;
  logic                desync_ev_q;
  logic                desync_q;
  logic                det_q;
  logic                disarmed_q;
  logic [COARSE_W-1:0] coarse_q;
  logic [DESYNC_W-1:0] desync_cnt_q;

  always_ff @(posedge clk_i) begin
    valid_q      <= rst_ni;
    load_due_q   <= accept && !time_host_load;
    accept_q     <= accept;
    desync_ev_q  <= desync_ev;
    desync_q     <= desync_o;
    det_q        <= det;
    disarmed_q   <= state == TS_DISARMED;
    coarse_q     <= tload_coarse;
    desync_cnt_q <= desync_cnt;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ------------------------------------------------------- time load

  a_ts_load_one_cycle :
  assert property (tload_load |=> !tload_load)
  else $error("time-load request high for two cycles");

  a_ts_load_after_accept :
  assert property (valid_q |-> (tload_load == load_due_q))
  else
    $error(
        "time-load request %0b, accepted pulse without host load in the last cycle %0b",
        tload_load,
        load_due_q
    );

  a_ts_fine_zero :
  assert property (tload_fine == '0)
  else $error("time-load fine 0x%0h, not 0", tload_fine);

  a_ts_coarse_held :
  assert property ((valid_q && !tload_load) |-> (tload_coarse == coarse_q))
  else $error("time-load coarse changed without a load request");

  // ------------------------------------------------------ decisions

  a_ts_one_event :
  assert property ($onehot0({accept, reject, miss}))
  else $error("accept %0b, reject %0b, miss %0b in one cycle", accept, reject, miss);

  a_ts_disarmed_ignores :
  assert property ((state == TS_DISARMED) |-> !(accept || reject || miss))
  else $error("a pulse judged while DISARMED");

  a_ts_judged_detection :
  assert property ((accept || reject) |-> det)
  else $error("a pulse accepted or rejected with no detection");

  a_ts_det_apart :
  assert property (valid_q |-> !(det && det_q))
  else $error("two detections in consecutive cycles");

  // ---------------------------------------------------------- desync

  a_ts_desync_count :
  assert property (desync_o == (desync_cnt == DESYNC_LIMIT))
  else $error("desync_o %0b with DESYNC_CNT %0d", desync_o, desync_cnt);

  a_ts_desync_count_max :
  assert property (desync_cnt <= DESYNC_LIMIT)
  else $error("DESYNC_CNT %0d above NB_SECOND_DESYNC_P", desync_cnt);

  a_ts_desync_rise :
  assert property ((valid_q && desync_o && !desync_q) |-> desync_ev_q)
  else $error("desync_o rose without a desync event");

  a_ts_desync_fall :
  assert property ((valid_q && !desync_o && desync_q) |-> accept_q)
  else $error("desync_o fell without an accepted pulse");

  a_ts_desync_accept_clears :
  assert property ((valid_q && accept_q) |-> (!desync_o && (desync_cnt == '0)))
  else $error("desync not cleared by an accepted pulse");

  a_ts_desync_holds_disarmed :
  assert property ((valid_q && disarmed_q) |-> (desync_cnt == desync_cnt_q))
  else $error("DESYNC_CNT changed while DISARMED");

endmodule
