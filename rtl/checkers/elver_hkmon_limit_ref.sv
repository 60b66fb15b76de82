// Reference of one HK monitor limit for the checkers and the formal harness,
// from the HK monitor page, section 6: violation and back-inside compare in
// the input's format, and the run of consecutive violating samples.
module elver_hkmon_limit_ref #(
    parameter bit IS_HIGH = 1'b0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic        sample_valid_i,
    input  logic [13:0] sample_i,
    input  logic [13:0] limit_i,
    input  logic [13:0] hyst_i,
    input  logic        fmt_signed_i,
    output logic        violates_o,
    output logic        back_inside_o,
    // violating samples of this input in a row, while enabled; saturates
    output logic [ 4:0] streak_o
);

  localparam logic [4:0] STREAK_MAX = 5'd16;

  // Values in the input's format, extended to 17 bits so that a limit plus
  // or minus the band never wraps.
  logic signed [16:0] sample_value;
  logic signed [16:0] limit_value;
  logic signed [16:0] band;
  logic [4:0] streak_q;

  assign sample_value = fmt_signed_i ? 17'($signed(sample_i)) : 17'(sample_i);
  assign limit_value = fmt_signed_i ? 17'($signed(limit_i)) : 17'(limit_i);
  assign band = 17'(hyst_i);

  assign violates_o = IS_HIGH ? (sample_value > limit_value) : (sample_value < limit_value);
  assign back_inside_o = IS_HIGH ? (sample_value <= limit_value - band) :
      (sample_value >= limit_value + band);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !en_i) begin
      streak_q <= '0;
    end else if (sample_valid_i) begin
      if (!violates_o) begin
        streak_q <= '0;
      end else if (streak_q < STREAK_MAX) begin
        streak_q <= streak_q + 5'd1;
      end
    end
  end

  assign streak_o = streak_q;

endmodule
