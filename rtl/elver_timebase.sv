// Time base: prescaler of FINE_DIV cycles, 16-bit fine counter carrying into
// the 32-bit coarse counter, the host's atomic load and the time-load port of
// a companion block (the host's load wins).
module elver_timebase
  import elver_pkg::*;
#(
    parameter int unsigned FINE_DIV_P = FINE_DIV
) (
    input logic                clk_i,
    input logic                rst_ni,
          elver_time_if.src    tbase,
          elver_tload_if.tbase tload
);

  localparam logic [PRESC_W-1:0] PRESC_LAST = PRESC_W'(FINE_DIV_P - 1);
  localparam logic [FINE_W-1:0] FINE_LAST = '1;

  logic [ PRESC_W-1:0] presc_q;
  logic [  FINE_W-1:0] fine_q;
  logic [COARSE_W-1:0] coarse_q;
  logic                port_loaded_q;
  logic                port_load;

  // One load acts on an edge: the host's LOAD_TIME, else the port's.
  assign port_load = tload.load & ~tbase.load;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      presc_q  <= '0;
      fine_q   <= '0;
      coarse_q <= '0;
    end else if (tbase.load) begin
      // The load restarts the prescaler so that the first fine increment
      // comes a full FINE_DIV cycles after the loaded instant.
      presc_q  <= '0;
      fine_q   <= tbase.load_fine;
      coarse_q <= tbase.load_coarse;
    end else if (port_load) begin
      presc_q  <= '0;
      fine_q   <= tload.load_fine;
      coarse_q <= tload.load_coarse;
    end else if (presc_q == PRESC_LAST) begin
      presc_q <= '0;
      fine_q  <= fine_q + 1'b1;
      if (fine_q == FINE_LAST) begin
        coarse_q <= coarse_q + 1'b1;
      end
    end else begin
      presc_q <= presc_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_loaded_q <= 1'b0;
    end else begin
      port_loaded_q <= port_load;
    end
  end

  assign tbase.presc       = presc_q;
  assign tbase.fine        = fine_q;
  assign tbase.coarse      = coarse_q;
  assign tbase.port_loaded = port_loaded_q;

  assign tload.presc       = presc_q;
  assign tload.fine        = fine_q;
  assign tload.coarse      = coarse_q;
  assign tload.host_load   = tbase.load;

endmodule
