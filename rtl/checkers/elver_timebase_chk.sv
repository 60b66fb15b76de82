// Time base checker: load priority on one edge (host LOAD_TIME, then the
// time-load port, then the tick; only the winner acts), prescaler restart on
// a load, and the time-load port's outputs (specification, sections 11 and
// 17). Bound into elver_timebase through its ports.
module elver_timebase_chk
  import elver_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = FINE_DIV
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                host_load,
    input logic [COARSE_W-1:0] host_coarse,
    input logic [  FINE_W-1:0] host_fine,
    input logic                port_load,
    input logic [COARSE_W-1:0] port_coarse,
    input logic [  FINE_W-1:0] port_fine,
    input logic                port_host_load,
    input logic [COARSE_W-1:0] port_coarse_out,
    input logic [  FINE_W-1:0] port_fine_out,
    input logic [ PRESC_W-1:0] port_presc_out,
    input logic [COARSE_W-1:0] coarse,
    input logic [  FINE_W-1:0] fine,
    input logic [ PRESC_W-1:0] presc,
    input logic                port_loaded
);

  localparam logic [PRESC_W-1:0] PRESC_LAST = PRESC_W'(FINE_DIV_P - 1);
  localparam logic [FINE_W-1:0] FINE_LAST = '1;

  // Requests of the cycle in priority order, and the one that wins.
  logic tick_due;
  logic port_wins;
  logic tick_wins;
  assign tick_due  = presc == PRESC_LAST;
  assign port_wins = port_load && !host_load;
  assign tick_wins = tick_due && !host_load && !port_load;

  // The value the winner gives on the next edge, kept for that edge.
  logic [COARSE_W-1:0] want_coarse;
  logic [  FINE_W-1:0] want_fine;
  logic [ PRESC_W-1:0] want_presc;
  always_comb begin
    if (host_load) begin
      want_coarse = host_coarse;
      want_fine   = host_fine;
      want_presc  = '0;
    end else if (port_load) begin
      want_coarse = port_coarse;
      want_fine   = port_fine;
      want_presc  = '0;
    end else if (tick_due) begin
      want_coarse = coarse + COARSE_W'(fine == FINE_LAST);
      want_fine   = fine + 1'b1;
      want_presc  = '0;
    end else begin
      want_coarse = coarse;
      want_fine   = fine;
      want_presc  = presc + 1'b1;
    end
  end

  logic                valid_q;
  logic                host_q;
  logic                port_wins_q;
  logic                port_lost_q;
  logic                tick_wins_q;
  logic                tick_lost_q;
  logic [COARSE_W-1:0] want_coarse_q;
  logic [  FINE_W-1:0] want_fine_q;
  logic [ PRESC_W-1:0] want_presc_q;

  always_ff @(posedge clk_i) begin
    valid_q       <= rst_ni;
    host_q        <= host_load;
    port_wins_q   <= port_wins;
    port_lost_q   <= port_load && host_load;
    tick_wins_q   <= tick_wins;
    tick_lost_q   <= tick_due && (host_load || port_load);
    want_coarse_q <= want_coarse;
    want_fine_q   <= want_fine;
    want_presc_q  <= want_presc;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni); a_tb_reset_zero :
  assert property (disable iff (1'b0) !rst_ni |=> ((coarse == '0) && (fine == '0) && (presc == '0)))
  else $error("time base not zero after a reset edge");

  // Only the winner of the last edge acted: the registers hold its value,
  // neither a mix of two sources nor a tick on top of a load.
  a_tb_one_source :
  assert property (valid_q |->
      ((coarse == want_coarse_q) && (fine == want_fine_q) && (presc == want_presc_q)))
  else
    $error(
        "time base 0x%0h.%0h presc %0d, expected 0x%0h.%0h presc %0d from the winning source",
        coarse,
        fine,
        presc,
        want_coarse_q,
        want_fine_q,
        want_presc_q
    );

  a_tb_load_restarts_presc :
  assert property ((valid_q && (host_q || port_wins_q)) |-> (presc == '0))
  else $error("prescaler %0d, not 0, after a load", presc);

  a_tb_port_loaded :
  assert property (valid_q |-> (port_loaded == port_wins_q))
  else $error("port_loaded %0b, port load acted on the last edge %0b", port_loaded, port_wins_q);

  a_tb_host_flag :
  assert property (port_host_load == host_load)
  else $error("time-load port host_load %0b, host load %0b", port_host_load, host_load);

  a_tb_port_outputs :
  assert property ((port_coarse_out == coarse) && (port_fine_out == fine) &&
                   (port_presc_out == presc))
  else $error("time-load port registers differ from the time base's");

  // ---------------------------------------------------------- covers

  c_tb_port_load :
  cover property (valid_q && port_wins_q);

  c_tb_port_lost_to_host :
  cover property (valid_q && port_lost_q);

  c_tb_tick_lost_to_load :
  cover property (valid_q && tick_lost_q);

  c_tb_tick :
  cover property (valid_q && tick_wins_q);

endmodule
