// HK limit monitor checker (HK monitor page, sections 6 and 7): the pins
// against the sticky flags and enables, the stop pulse, no onset or alarm
// before a persistence run of violations, flags cleared only by a W1C, and
// violation counters that count violations, saturate and never wrap.
module elver_hkmon_chk (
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
    // register and limit state
    input logic [ 7:0]       alarm,
    input logic [ 7:0]       active,
    input logic [ 7:0]       lim_en,
    input logic [ 7:0]       irq_en,
    input logic [ 7:0]       stop_en,
    input logic [ 3:0][ 3:0] persist,
    input logic [ 3:0]       fmt_signed,
    input logic [ 3:0][13:0] low,
    input logic [ 3:0][13:0] high,
    input logic [ 3:0][13:0] hyst,
    input logic [ 7:0][15:0] vcount,
    // pins
    input logic              alarm_o,
    input logic              irq_o,
    input logic              stop_o
);

  localparam int unsigned HK_INPUTS = 4;
  localparam int unsigned LIMITS = 8;
  localparam logic [3:0] TAG_HK0 = 4'd8;
  localparam logic [15:0] COUNT_MAX = 16'hFFFF;
  localparam logic [11:0] REG_ALARM = 12'h000;
  localparam logic [11:0] INPUT_BASE = 12'h100;
  localparam logic [11:0] OFS_CLEAR = 12'h01C;
  localparam int unsigned INPUT_STRIDE = 32;

  // An HK sample record of each input in this cycle (section 4).
  logic hk_record;
  logic [HK_INPUTS-1:0] hk_sample;
  assign hk_record = obs_push && !obs_pair_first && !obs_pair_second && (obs_tag >= TAG_HK0)
      && (obs_tag < TAG_HK0 + 4'(HK_INPUTS));
  for (genvar i = 0; i < HK_INPUTS; i++) begin : g_sample
    assign hk_sample[i] = hk_record && (obs_tag == TAG_HK0 + 4'(i));
  end

  // The write acting in this cycle: an access phase accepted by the slave.
  logic write_act;
  logic [11:0] write_offset;
  logic [LIMITS-1:0] w1c_mask;
  logic [LIMITS-1:0] count_clear;
  assign write_act = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr;
  assign write_offset = {apb_paddr[11:2], 2'b00};
  assign w1c_mask = (write_act && write_offset == REG_ALARM) ? apb_pwdata[7:0] : '0;
  for (genvar i = 0; i < HK_INPUTS; i++) begin : g_clear
    logic clear_write;
    assign clear_write = write_act
        && (write_offset == INPUT_BASE + 12'(INPUT_STRIDE * i) + OFS_CLEAR);
    assign count_clear[i] = clear_write && apb_pwdata[0];
    assign count_clear[HK_INPUTS+i] = clear_write && apb_pwdata[1];
  end

  // Reference compare and run of violations per limit.
  logic [LIMITS-1:0] violates;
  logic [LIMITS-1:0] back_inside;
  logic [LIMITS-1:0] sample_of;
  logic [LIMITS-1:0] run_reached;
  for (genvar b = 0; b < LIMITS; b++) begin : g_limit
    localparam int unsigned INPUT = b % HK_INPUTS;
    localparam bit IS_HIGH = b >= HK_INPUTS;
    logic [4:0] streak;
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
        .violates_o    (violates[b]),
        .back_inside_o (back_inside[b]),
        .streak_o      (streak)
    );
    assign sample_of[b] = hk_sample[INPUT];
    // This sample completes a run of P = PERSIST + 1 violations.
    assign run_reached[b] = lim_en[b] && hk_sample[INPUT] && violates[b]
        && (32'(streak) + 1 >= 32'(persist[INPUT]) + 1);
  end

  // Values sampled in a reset cycle come from before the reset edge: the
  // properties over time start one cycle after the first cycle out of reset.
  logic past_ok_q;
  always_ff @(posedge clk_i) begin
    past_ok_q <= rst_ni;
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || !past_ok_q);

  // ---------------------------------------------------------------- pins
  a_alarm_pin :
  assert property (alarm_o == |(alarm & lim_en))
  else $error("alarm_o is not the OR of ALARM AND LIM_EN");

  a_irq_pin :
  assert property (irq_o == |(alarm & irq_en))
  else $error("irq_o is not the OR of ALARM AND IRQ_EN");

  // stop_o follows an onset (ACTIVE rising) on a limit with STOP_EN of the
  // onset cycle, one cycle per record: high two cycles in a row only for
  // records in consecutive cycles.
  a_stop_onset :
  assert property (stop_o == |(active & ~$past(active) & $past(stop_en)))
  else $error("stop_o does not match an onset with STOP_EN");

  a_stop_after_record :
  assert property (stop_o |-> $past(hk_record))
  else $error("stop_o without an HK record in the cycle before");

  a_stop_one_cycle :
  assert property ((stop_o && !hk_record) |=> !stop_o)
  else $error("stop_o high for more than one cycle per record");

  for (genvar b = 0; b < LIMITS; b++) begin : g_prop
    // ------------------------------------------------- persistence
    a_onset_after_run :
    assert property ($rose(active[b]) |-> $past(run_reached[b]))
    else $error("limit %0d: ACTIVE rose before PERSIST + 1 violations in a row", b);

    a_alarm_after_run :
    assert property ($rose(alarm[b]) |-> $past(run_reached[b] || (active[b] && lim_en[b])))
    else $error("limit %0d: ALARM set before PERSIST + 1 violations in a row", b);

    a_active_ends :
    assert property ($fell(active[b]) |-> $past(!lim_en[b] || (sample_of[b] && back_inside[b])))
    else $error("limit %0d: ACTIVE fell with the limit enabled and no sample back inside", b);

    a_disabled_idle :
    assert property ($past(!lim_en[b]) |-> !active[b])
    else $error("limit %0d: ACTIVE after a cycle with the limit disabled", b);

    // ------------------------------------------------- sticky flag
    a_alarm_sticky :
    assert property ($fell(alarm[b]) |-> $past(w1c_mask[b]))
    else $error("limit %0d: ALARM cleared without a W1C", b);

    a_alarm_set_wins :
    assert property ((active[b] && lim_en[b]) |=> alarm[b])
    else $error("limit %0d: ALARM not set while the violation is active", b);

    // ------------------------------------------------- counter
    a_count_saturates :
    assert property ((vcount[b] == COUNT_MAX && !count_clear[b]) |=> (vcount[b] == COUNT_MAX))
    else $error("limit %0d: violation count left 0xFFFF without a clear", b);

    a_count_step :
    assert property (!count_clear[b] |=> (vcount[b] == $past(
        vcount[b]
    )) || (vcount[b] == $past(
        vcount[b]
    ) + 16'd1))
    else $error("limit %0d: violation count moved by more than one", b);

    a_count_cause :
    assert property ((vcount[b] != $past(
        vcount[b]
    )) |-> $past(
        count_clear[b] || (lim_en[b] && sample_of[b] && violates[b])
    ))
    else $error("limit %0d: violation count changed without a violation or a clear", b);

    a_count_counts :
    assert property ((lim_en[b] && sample_of[b] && violates[b] && !count_clear[b]
                      && vcount[b] != COUNT_MAX) |=> (vcount[b] == $past(
        vcount[b]
    ) + 16'd1))
    else $error("limit %0d: a violating sample was not counted", b);

    a_count_clear :
    assert property (count_clear[b] |=> (vcount[b] == 16'($past(
        lim_en[b] && sample_of[b] && violates[b]
    ))))
    else $error("limit %0d: a cleared count is not 0, or 1 with a violation", b);
  end

endmodule
