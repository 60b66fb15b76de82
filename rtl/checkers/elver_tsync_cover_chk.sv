// Test-plan cover points of the external time-sync block: each mode and
// edge, accepted, rejected and missed pulses, desync set and cleared, a load
// lost to a host load and a load on a due tick. Bound into elver_tsync_top.
module elver_tsync_cover_chk
  import elver_pkg::*;
  import elver_tsync_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = FINE_DIV
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    tload_load,
    input logic                    time_host_load,
    input logic      [ FINE_W-1:0] time_fine,
    input logic      [PRESC_W-1:0] time_presc,
    input logic                    desync_o,
    input logic                    det,
    input ts_state_e               state,
    input logic                    mode,
    input logic                    edge_sel,
    input logic                    accept,
    input logic                    reject,
    input logic                    miss,
    input logic                    desync_ev
);

  localparam logic [PRESC_W-1:0] PRESC_LAST = PRESC_W'(FINE_DIV_P - 1);
  localparam logic [FINE_W-1:0] FINE_LAST = '1;

  logic tick_due;
  assign tick_due = time_presc == PRESC_LAST;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); c_tsync_accept_one_shot :
  cover property (accept && (mode == MODE_ONE_SHOT));

  c_tsync_accept_continuous_armed :
  cover property (accept && (mode == MODE_CONTINUOUS) && (state == TS_ARMED));

  c_tsync_accept_tracking :
  cover property (accept && (state == TS_TRACKING));

  c_tsync_accept_falling_edge :
  cover property (accept && edge_sel);

  c_tsync_detect_disarmed :
  cover property (det && (state == TS_DISARMED));

  c_tsync_reject :
  cover property (reject);

  c_tsync_miss :
  cover property (miss);

  c_tsync_desync_set :
  cover property (desync_ev);

  c_tsync_desync_cleared :
  cover property (accept && desync_o);

  c_tsync_accept_on_second :
  cover property (accept && (state != TS_DISARMED) && (time_fine == FINE_LAST) && tick_due);

  c_tsync_host_load_at_decision :
  cover property (accept && time_host_load);

  c_tsync_host_load_at_request :
  cover property (tload_load && time_host_load);

  c_tsync_load_on_tick :
  cover property (tload_load && !time_host_load && tick_due);

endmodule
