// HK limit monitor: one limit of one input. Violation compare with
// hysteresis, persistence run, the active violation and its saturating
// violation counter (HK monitor page, section 6).
module elver_hkmon_limit
  import elver_pkg::*;
  import elver_hkmon_pkg::*;
#(
    // 1 for a high limit (violated above), 0 for a low limit (below).
    parameter bit IS_HIGH = 1'b0
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        en_i,
    input  logic                        sample_valid_i,
    // Sample and limit widened to WIDE_W bits in the input's format.
    input  logic signed [   WIDE_W-1:0] sample_i,
    input  logic signed [   WIDE_W-1:0] limit_i,
    input  logic        [ SAMPLE_W-1:0] hyst_i,
    input  logic        [PERSIST_W-1:0] persist_i,
    input  logic                        count_clr_i,
    output logic                        onset_o,
    output logic                        active_o,
    output logic        [ VCOUNT_W-1:0] count_o
);

  localparam logic [VCOUNT_W-1:0] COUNT_MAX = '1;

  logic        [PERSIST_W-1:0] run_q;
  logic                        active_q;
  logic        [ VCOUNT_W-1:0] count_q;

  logic signed [   WIDE_W-1:0] excess;
  logic signed [   WIDE_W-1:0] excess_hyst;
  logic                        violates;
  logic                        back_inside;
  logic                        onset;
  logic        [ VCOUNT_W-1:0] count_base;

  // excess > 0 is a violation; excess <= -HYST is back inside by at least
  // the hysteresis. Both operands lie in one 14-bit range, so neither the
  // difference nor the sum with HYST can leave WIDE_W bits.
  assign excess = IS_HIGH ? (sample_i - limit_i) : (limit_i - sample_i);
  assign excess_hyst = excess + $signed(WIDE_W'(hyst_i));
  assign violates = sample_valid_i && (excess > 0);
  assign back_inside = excess_hyst <= 0;
  // RUN + 1 >= P, with P = persist + 1: also true when PERSIST was lowered
  // below a run already reached.
  assign onset = en_i && violates && !active_q && (run_q >= persist_i);

  // A clear acts before the sample of its cycle, which is counted after it.
  assign count_base = count_clr_i ? '0 : count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_q    <= '0;
      active_q <= 1'b0;
      count_q  <= '0;
    end else begin
      if (!en_i) begin
        run_q    <= '0;
        active_q <= 1'b0;
      end else if (sample_valid_i) begin
        if (onset) begin
          run_q    <= '0;
          active_q <= 1'b1;
        end else if (active_q) begin
          run_q <= '0;
          if (back_inside) begin
            active_q <= 1'b0;
          end
        end else begin
          run_q <= violates ? run_q + 1'b1 : '0;
        end
      end
      if (en_i && violates && (count_base != COUNT_MAX)) begin
        count_q <= count_base + 1'b1;
      end else begin
        count_q <= count_base;
      end
    end
  end

  assign onset_o  = onset;
  assign active_o = active_q;
  assign count_o  = count_q;

endmodule
