// Time-sync pulse detection: synchronizer, active-level select and glitch
// filter. A pulse is detected once, in the cycle in which its active level
// has held FILTER consecutive synchronized cycles.
module elver_tsync_filter
  import elver_tsync_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     sync_i,
          elver_tsync_cfg_if.filter cfg
);

  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  logic             level;
  logic             active;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_target;

  elver_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sync_i),
      .q_o   (level)
  );

  assign active = level ^ cfg.edge_sel;

  // run_q counts the active cycles before this one; a length of 0 acts as 1.
  assign run_target = (cfg.filter_len == '0) ? '0 : RUN_W'(cfg.filter_len - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else if (!active) begin
      run_q <= '0;
    end else if (run_q != RUN_MAX) begin
      run_q <= run_q + 1'b1;
    end
  end

  assign cfg.det   = active && (run_q == run_target);
  assign cfg.level = level;

endmodule
