// Time-sync control: arming state, window counter with accept, reject and
// missed-window decisions, load value (preset or nearest second) and the
// time-load request, drift of each accepted pulse, desync count and pin.
module elver_tsync_ctrl
  import elver_pkg::*;
  import elver_tsync_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = FINE_DIV,
    parameter int unsigned NB_SECOND_DESYNC_P = 60
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
           elver_tsync_cfg_if.ctrl cfg,
           elver_tload_if.ctrl     tload,
    output logic                   desync_o
);

  // Position in the second, wide enough for any input value without wrap.
  localparam int unsigned POS_W = 28;
  localparam logic [POS_W-1:0] SECOND_CYCLES = POS_W'(64'(FINE_DIV_P) << FINE_W);
  localparam logic [POS_W-1:0] HALF_SECOND = SECOND_CYCLES >> 1;
  // The time base reaches the position of cycle d on the load edge d+2.
  localparam logic [POS_W-1:0] LOAD_LEAD = POS_W'(2);
  localparam logic [PRESC_W-1:0] PRESC_LAST = PRESC_W'(FINE_DIV_P - 1);
  localparam logic [FINE_W-1:0] FINE_LAST = '1;
  localparam logic [DESYNC_W-1:0] DESYNC_LIMIT = DESYNC_W'(NB_SECOND_DESYNC_P);

  ts_state_e                 state_q;
  logic      [ELAPSED_W-1:0] elapsed_q;
  logic                      load_q;
  logic      [ COARSE_W-1:0] load_coarse_q;
  logic      [ DESYNC_W-1:0] desync_cnt_q;
  logic                      desync_q;

  logic      [ELAPSED_W-1:0] window_lo_sum;
  logic      [ELAPSED_W-1:0] window_end;
  logic                      in_window;
  logic                      accept;
  logic                      reject;
  logic                      miss;
  logic                      load_go;
  logic      [    POS_W-1:0] position;
  logic      [    POS_W-1:0] position_at_load;
  logic                      past_half;
  logic      [   WORD_W-1:0] drift;
  logic      [ COARSE_W-1:0] nearest;
  logic      [ COARSE_W-1:0] load_value;
  logic                      second_tick;
  logic                      count_second;
  logic                      desync_ev;

  // Window bounds are compared as sums so that P - T never underflows.
  assign window_lo_sum = elapsed_q + ELAPSED_W'(cfg.tolerance);
  assign window_end = ELAPSED_W'(cfg.period) + ELAPSED_W'(cfg.tolerance);
  assign in_window = (window_lo_sum >= ELAPSED_W'(cfg.period)) && (elapsed_q <= window_end);

  assign accept = cfg.det && ((state_q == TS_ARMED) || ((state_q == TS_TRACKING) && in_window));
  assign reject = cfg.det && (state_q == TS_TRACKING) && !in_window;
  assign miss = !cfg.det && (state_q == TS_TRACKING) && (elapsed_q == window_end);

  // A host LOAD_TIME in the decision cycle changes the time base before the
  // port's load could act, so the port's load is not raised at all.
  assign load_go = accept && !tload.host_load;

  // Local time at the load edge, rounded to the nearest second; exactly half
  // a second goes to the next one.
  assign position = POS_W'(tload.fine) * POS_W'(FINE_DIV_P) + POS_W'(tload.presc);
  assign position_at_load = position + LOAD_LEAD;
  assign past_half = position_at_load >= HALF_SECOND;
  assign drift = past_half ? WORD_W'(position_at_load) - WORD_W'(SECOND_CYCLES) :
                 WORD_W'(position_at_load);
  assign nearest = past_half ? tload.coarse + 1'b1 : tload.coarse;
  assign load_value = ((cfg.mode == MODE_CONTINUOUS) && !cfg.preset_pend) ? nearest : cfg.preset;

  // A coarse second is the time base's own carry; a load on the next edge
  // wins over the tick and is not a second.
  assign second_tick = (tload.fine == FINE_LAST) && (tload.presc == PRESC_LAST) &&
                       !tload.host_load && !load_q;
  assign count_second = !accept && (state_q != TS_DISARMED) && second_tick &&
                        (desync_cnt_q < DESYNC_LIMIT);
  assign desync_ev = count_second && (desync_cnt_q == DESYNC_LIMIT - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q       <= TS_DISARMED;
      elapsed_q     <= '0;
      load_q        <= 1'b0;
      load_coarse_q <= '0;
      desync_cnt_q  <= '0;
      desync_q      <= 1'b0;
    end else begin
      load_q <= load_go;
      if (load_go) begin
        load_coarse_q <= load_value;
      end

      if (cfg.stop) begin
        state_q <= TS_DISARMED;
      end else if (cfg.arm) begin
        state_q <= TS_ARMED;
      end else if (accept) begin
        state_q <= (cfg.mode == MODE_CONTINUOUS) ? TS_TRACKING : TS_DISARMED;
      end

      // A miss moves the reference by one period, as if the pulse had come
      // on time.
      if (accept) begin
        elapsed_q <= ELAPSED_W'(1);
      end else if (miss) begin
        elapsed_q <= ELAPSED_W'(cfg.tolerance) + 1'b1;
      end else if (state_q == TS_TRACKING) begin
        elapsed_q <= elapsed_q + 1'b1;
      end else begin
        elapsed_q <= '0;
      end

      if (accept) begin
        desync_cnt_q <= '0;
        desync_q     <= 1'b0;
      end else if (count_second) begin
        desync_cnt_q <= desync_cnt_q + 1'b1;
        if (desync_ev) begin
          desync_q <= 1'b1;
        end
      end
    end
  end

  assign tload.load        = load_q;
  assign tload.load_coarse = load_coarse_q;
  // Fine time always restarts at 0 on a sync load.
  assign tload.load_fine   = '0;

  assign cfg.state         = state_q;
  assign cfg.accept        = accept;
  assign cfg.reject        = reject;
  assign cfg.miss          = miss;
  assign cfg.desync_ev     = desync_ev;
  // Lost to a host load in the decision cycle, or dropped by the core when
  // the host loads in the cycle of the port's request.
  assign cfg.load_lost     = (accept && tload.host_load) || (load_q && tload.host_load);
  assign cfg.drift         = drift;
  assign cfg.desync        = desync_q;
  assign cfg.desync_cnt    = desync_cnt_q;

  assign desync_o          = desync_q;

endmodule
