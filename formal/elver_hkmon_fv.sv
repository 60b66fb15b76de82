// Formal harness of the HK limit monitor: no ACTIVE and no ALARM flag
// before PERSIST + 1 violations in a row of that limit (HK monitor page,
// section 6), and violation counters that saturate and never wrap, with the
// record stream and the APB port unconstrained.
module elver_hkmon_fv (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        obs_push_i,
    input logic        obs_pair_first_i,
    input logic        obs_pair_second_i,
    input logic [ 3:0] obs_tag_i,
    input logic [31:0] obs_payload_i,
    input logic        apb_psel_i,
    input logic        apb_penable_i,
    input logic        apb_pwrite_i,
    input logic [11:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i
);

  localparam int unsigned HK_INPUTS = 4;
  localparam int unsigned LIMITS = 8;
  localparam logic [3:0] TAG_HK0 = 4'd8;

  logic [31:0] apb_prdata_o;
  logic        apb_pready_o;
  logic        apb_pslverr_o;
  logic        alarm_o;
  logic        irq_o;
  logic        stop_o;

  elver_hkmon_top u_hkmon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .obs_push_i       (obs_push_i),
      .obs_pair_first_i (obs_pair_first_i),
      .obs_pair_second_i(obs_pair_second_i),
      .obs_tag_i        (obs_tag_i),
      .obs_payload_i    (obs_payload_i),
      .apb_psel_i       (apb_psel_i),
      .apb_penable_i    (apb_penable_i),
      .apb_pwrite_i     (apb_pwrite_i),
      .apb_paddr_i      (apb_paddr_i),
      .apb_pwdata_i     (apb_pwdata_i),
      .apb_prdata_o     (apb_prdata_o),
      .apb_pready_o     (apb_pready_o),
      .apb_pslverr_o    (apb_pslverr_o),
      .alarm_o          (alarm_o),
      .irq_o            (irq_o),
      .stop_o           (stop_o)
  );

  // Register and limit state of the monitor, by hierarchical reference.
  logic [   LIMITS-1:0]       alarm;
  logic [   LIMITS-1:0]       lim_en;
  logic [   LIMITS-1:0]       active;
  logic [HK_INPUTS-1:0][ 3:0] persist;
  logic [HK_INPUTS-1:0]       fmt_signed;
  logic [HK_INPUTS-1:0][13:0] low;
  logic [HK_INPUTS-1:0][13:0] high;
  logic [HK_INPUTS-1:0][13:0] hyst;
  assign alarm = u_hkmon.u_regs.alarm_q;
  assign lim_en = u_hkmon.u_regs.lim_en_q;
  assign persist = u_hkmon.u_regs.persist_q;
  assign fmt_signed = u_hkmon.u_regs.signed_q;
  assign low = u_hkmon.u_regs.low_q;
  assign high = u_hkmon.u_regs.high_q;
  assign hyst = u_hkmon.u_regs.hyst_q;

  logic unused_outputs;
  assign unused_outputs = ^{apb_prdata_o, apb_pready_o, apb_pslverr_o, irq_o, stop_o};

  // The solver's first state is arbitrary; the first cycle is a reset cycle.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  logic hk_record;
  assign hk_record = obs_push_i && !obs_pair_first_i && !obs_pair_second_i
      && (obs_tag_i >= TAG_HK0) && (obs_tag_i < TAG_HK0 + 4'(HK_INPUTS));

  // History: the previous cycle's flags and whether its sample completed a
  // run of PERSIST + 1 violations. Cleared by reset like the design.
  logic [LIMITS-1:0] alarm_prev_q;
  logic [LIMITS-1:0] active_prev_q;
  logic [LIMITS-1:0] run_reached_q;
  logic [LIMITS-1:0] en_active_q;
  logic [LIMITS-1:0] run_reached;
  logic              rst_prev_q;

  for (genvar b = 0; b < LIMITS; b++) begin : g_limit
    localparam int unsigned INPUT = b % HK_INPUTS;
    localparam int unsigned SIDE = b / HK_INPUTS;
    localparam bit IS_HIGH = b >= HK_INPUTS;
    logic        sample_valid;
    logic        violates;
    logic        back_inside;
    logic [ 4:0] streak;
    logic [ 3:0] design_run;
    logic [15:0] count;
    logic [15:0] count_prev_q;
    logic        count_clear;
    logic        count_clear_q;
    assign sample_valid = hk_record && (obs_tag_i == TAG_HK0 + 4'(INPUT));
    assign active[b] = u_hkmon.u_eval.g_input[INPUT].g_limit[SIDE].u_limit.active_q;
    assign design_run = u_hkmon.u_eval.g_input[INPUT].g_limit[SIDE].u_limit.run_q;
    assign count = u_hkmon.u_eval.g_input[INPUT].g_limit[SIDE].u_limit.count_q;
    // A CLEAR write of this counter acting in this cycle (section 5).
    assign count_clear = apb_psel_i && apb_penable_i && apb_pready_o && apb_pwrite_i
        && !apb_pslverr_o && ({apb_paddr_i[11:2], 2'b00} == 12'h11C + 12'(32 * INPUT))
        && apb_pwdata_i[SIDE];
    always_ff @(posedge clk_i) begin
      count_prev_q  <= count;
      count_clear_q <= count_clear;
    end

    elver_hkmon_limit_ref #(
        .IS_HIGH(IS_HIGH)
    ) u_ref (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .en_i          (lim_en[b]),
        .sample_valid_i(sample_valid),
        .sample_i      (obs_payload_i[13:0]),
        .limit_i       (IS_HIGH ? high[INPUT] : low[INPUT]),
        .hyst_i        (hyst[INPUT]),
        .fmt_signed_i  (fmt_signed[INPUT]),
        .violates_o    (violates),
        .back_inside_o (back_inside),
        .streak_o      (streak)
    );

    assign run_reached[b] = lim_en[b] && sample_valid && violates
        && ({1'b0, streak} + 6'd1 >= {2'b00, persist[INPUT]} + 6'd1);

    always_comb begin
      if (!first_cycle_q && rst_prev_q) begin
        // The properties: ACTIVE rises only on a sample that completes a
        // run of PERSIST + 1 violations; ALARM rises only then or while
        // the violation is active and enabled.
        a_onset_after_run : assert (!(active[b] && !active_prev_q[b]) || run_reached_q[b]);
        a_alarm_after_run :
        assert (!(alarm[b] && !alarm_prev_q[b]) || run_reached_q[b] || en_active_q[b]);
        // The violation counter saturates at 0xFFFF and never wraps.
        a_count_saturates :
        assert (count_clear_q || (count_prev_q != 16'hFFFF) || (count == 16'hFFFF));
      end
      if (!first_cycle_q) begin
        // Invariant that makes the proof inductive: the design's run of
        // violations is never longer than the reference's.
        a_run_within_streak : assert ({1'b0, design_run} <= streak);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rst_prev_q    <= rst_ni;
    alarm_prev_q  <= alarm;
    active_prev_q <= active;
    run_reached_q <= run_reached;
    en_active_q   <= active & lim_en;
  end

  logic alarm_pin_prev_q;
  always_ff @(posedge clk_i) begin
    alarm_pin_prev_q <= alarm_o;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      a_alarm_pin : assert (!rst_prev_q || (alarm_o == |(alarm & lim_en)));
      // Reachability for the cover task: the alarm pin rises, with one and
      // with two samples of persistence.
      c_alarm_pin : cover (rst_prev_q && alarm_o && !alarm_pin_prev_q);
      c_onset_p1 : cover (rst_prev_q && active[0] && !active_prev_q[0] && persist[0] == 4'd0);
      c_onset_p2 :
      cover (rst_prev_q && active[4] && !active_prev_q[4] && persist[0] == 4'd1 && fmt_signed[0]);
    end
  end

endmodule
