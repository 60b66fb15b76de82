// Test-plan cover points of the HK limit monitor (HK monitor page, sections
// 6 and 7): each limit of each input raising its alarm, persistence reached
// and broken one sample short, hysteresis re-arm, the stop pulse and a W1C
// against a violation in the same cycle. Bound into elver_hkmon_top.
module elver_hkmon_cover_chk (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              obs_push,
    input logic              obs_pair_first,
    input logic              obs_pair_second,
    input logic [ 3:0]       obs_tag,
    input logic [31:0]       obs_payload,
    input logic              apb_psel,
    input logic              apb_penable,
    input logic              apb_pwrite,
    input logic [11:0]       apb_paddr,
    input logic [31:0]       apb_pwdata,
    input logic              apb_pready,
    input logic              apb_pslverr,
    input logic [ 7:0]       alarm,
    input logic [ 7:0]       active,
    input logic [ 7:0]       lim_en,
    input logic [ 3:0][ 3:0] persist,
    input logic [ 3:0]       fmt_signed,
    input logic [ 3:0][13:0] low,
    input logic [ 3:0][13:0] high,
    input logic [ 3:0][13:0] hyst,
    input logic [ 7:0][15:0] vcount,
    input logic              stop_o
);

  localparam int unsigned HK_INPUTS = 4;
  localparam int unsigned LIMITS = 8;
  localparam logic [3:0] TAG_HK0 = 4'd8;
  localparam logic [3:0] PERSIST_16 = 4'd15;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  localparam logic [11:0] REG_ALARM = 12'h000;
  localparam logic [11:0] INPUT_BASE = 12'h100;
  localparam logic [11:0] OFS_CLEAR = 12'h01C;
  localparam int unsigned INPUT_STRIDE = 32;
  localparam int unsigned CLEAR_PEAK = 2;

  logic hk_record;
  logic [HK_INPUTS-1:0] hk_sample;
  assign hk_record = obs_push && !obs_pair_first && !obs_pair_second && (obs_tag >= TAG_HK0)
      && (obs_tag < TAG_HK0 + 4'(HK_INPUTS));
  for (genvar i = 0; i < HK_INPUTS; i++) begin : g_sample
    assign hk_sample[i] = hk_record && (obs_tag == TAG_HK0 + 4'(i));
  end

  logic write_act;
  logic [LIMITS-1:0] w1c_mask;
  assign write_act = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
  assign w1c_mask  = (write_act && {apb_paddr[11:2], 2'b00} == REG_ALARM) ? apb_pwdata[7:0] : '0;

  // A peak-hold clear of input i in the cycle of a sample of that input.
  logic [HK_INPUTS-1:0] peak_clear_sample;
  for (genvar i = 0; i < HK_INPUTS; i++) begin : g_peak
    assign peak_clear_sample[i] = write_act && apb_pwdata[CLEAR_PEAK] && hk_sample[i]
        && ({apb_paddr[11:2], 2'b00} == INPUT_BASE + 12'(INPUT_STRIDE * i) + OFS_CLEAR);
  end

  // Per limit: this cycle's sample and its run, an onset in this cycle,
  // and whether the last violation ended back inside (re-armed).
  logic [LIMITS-1:0] onset;
  logic [LIMITS-1:0] short_run;
  logic [LIMITS-1:0] rearmed_q;
  logic [LIMITS-1:0] alarm_q;
  logic [LIMITS-1:0] saturated_count;
  logic [LIMITS-1:0] persist_16;
  logic [LIMITS-1:0] onset_signed;
  for (genvar b = 0; b < LIMITS; b++) begin : g_limit
    localparam int unsigned INPUT = b % HK_INPUTS;
    localparam bit IS_HIGH = b >= HK_INPUTS;
    logic violates;
    logic back_inside;
    logic [4:0] streak;
    logic [4:0] persist_count;
    elver_hkmon_limit_ref #(
        .IS_HIGH(IS_HIGH)
    ) u_ref (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .en_i          (lim_en[b]),
        .sample_valid_i(hk_sample[INPUT]),
        .sample_i      (obs_payload[13:0]),
        .limit_i       (IS_HIGH ? high[INPUT] : low[INPUT]),
        .hyst_i        (hyst[INPUT]),
        .fmt_signed_i  (fmt_signed[INPUT]),
        .violates_o    (violates),
        .back_inside_o (back_inside),
        .streak_o      (streak)
    );
    assign persist_count = 5'(persist[INPUT]) + 5'd1;
    assign onset[b] = lim_en[b] && hk_sample[INPUT] && !active[b] && violates
        && (streak + 5'd1 >= persist_count);
    // P - 1 violations in a row, then a sample that does not violate.
    assign short_run[b] = lim_en[b] && hk_sample[INPUT] && !active[b] && !violates
        && (persist_count > 5'd1) && (streak + 5'd1 == persist_count);
    assign saturated_count[b] = lim_en[b] && hk_sample[INPUT] && violates
        && (vcount[b] == COUNT_MAX);
    assign persist_16[b] = onset[b] && (persist[INPUT] == PERSIST_16);
    assign onset_signed[b] = onset[b] && fmt_signed[INPUT];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !lim_en[b] || onset[b]) begin
        rearmed_q[b] <= 1'b0;
      end else if (active[b] && hk_sample[INPUT] && back_inside) begin
        rearmed_q[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    alarm_q <= alarm;
  end

  // An onset raises the flag on the next edge; the point is that edge.
  logic [LIMITS-1:0] alarm_rise;
  assign alarm_rise = alarm & ~alarm_q;

  logic past_ok_q;
  always_ff @(posedge clk_i) begin
    past_ok_q <= rst_ni;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !past_ok_q);

  // ------------------------------------------- alarm raised, per limit
  cov_alarm_lo0 :
  cover property (alarm_rise[0]);
  cov_alarm_lo1 :
  cover property (alarm_rise[1]);
  cov_alarm_lo2 :
  cover property (alarm_rise[2]);
  cov_alarm_lo3 :
  cover property (alarm_rise[3]);
  cov_alarm_hi0 :
  cover property (alarm_rise[4]);
  cov_alarm_hi1 :
  cover property (alarm_rise[5]);
  cov_alarm_hi2 :
  cover property (alarm_rise[6]);
  cov_alarm_hi3 :
  cover property (alarm_rise[7]);

  // ------------------------------------------------------- persistence
  cov_persistence_reached_16 :
  cover property (|persist_16);
  cov_persistence_short :
  cover property (|short_run);

  // -------------------------------------------------------- hysteresis
  cov_hysteresis_rearm :
  cover property (|(onset & rearmed_q));

  // ----------------------------------------------------- stop, W1C, counts
  cov_stop_pulse :
  cover property (stop_o);
  cov_w1c_at_onset :
  cover property (|(w1c_mask & onset));
  cov_w1c_while_active :
  cover property (|(w1c_mask & alarm & active & lim_en));
  cov_count_saturated :
  cover property (|saturated_count);
  cov_peak_clear_with_sample :
  cover property (|peak_clear_sample);
  cov_onset_twos_complement :
  cover property (|onset_signed);

endmodule
