// HK limit monitor evaluation: picks the HK sample records off the push
// observation port and keeps, per input, the last sample, the peak hold and
// the low and high limit checks (HK monitor page, sections 4 and 6).
module elver_hkmon_eval
  import elver_pkg::*;
  import elver_hkmon_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
          elver_push_if.sink      obs,
          elver_hkmon_cfg_if.eval cfg
);

  logic [SAMPLE_W-1:0] sample;
  // The fine time in the payload's upper bits is not checked.
  logic [PAYLOAD_W-SAMPLE_W-1:0] unused_fine_time;
  logic hk_record;

  // Both formats widen to one signed range, so one comparator serves both.
  function automatic logic signed [WIDE_W-1:0] widen(logic [SAMPLE_W-1:0] value, logic fmt_signed);
    return fmt_signed ? WIDE_W'($signed(value)) : WIDE_W'(value);
  endfunction

  assign sample = obs.payload[SAMPLE_W-1:0];
  assign unused_fine_time = obs.payload[PAYLOAD_W-1:SAMPLE_W];
  // The core never marks an HK sample as a TSTAMP pair record; a record so
  // marked is not a sample.
  assign hk_record = obs.push && !obs.pair_first && !obs.pair_second;

  for (genvar input_idx = 0; input_idx < HK_INPUTS; input_idx++) begin : g_input
    logic                       sample_valid;
    logic signed [  WIDE_W-1:0] sample_wide;
    logic signed [  WIDE_W-1:0] min_wide;
    logic signed [  WIDE_W-1:0] max_wide;
    logic signed [  WIDE_W-1:0] low_wide;
    logic signed [  WIDE_W-1:0] high_wide;
    logic        [SAMPLE_W-1:0] last_q;
    logic        [SAMPLE_W-1:0] min_q;
    logic        [SAMPLE_W-1:0] max_q;
    logic                       valid_q;
    logic                       peak_start;

    assign sample_valid = hk_record && (obs.tag == TAG_HK0 + TAG_W'(input_idx));

    assign sample_wide = widen(sample, cfg.fmt_signed[input_idx]);
    assign min_wide = widen(min_q, cfg.fmt_signed[input_idx]);
    assign max_wide = widen(max_q, cfg.fmt_signed[input_idx]);
    assign low_wide = widen(cfg.low[input_idx], cfg.fmt_signed[input_idx]);
    assign high_wide = widen(cfg.high[input_idx], cfg.fmt_signed[input_idx]);

    // The first sample after a reset or a peak clear (also one in the cycle
    // of the clear) starts the peak hold.
    assign peak_start = cfg.clr_peak[input_idx] || !valid_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        last_q  <= '0;
        min_q   <= '0;
        max_q   <= '0;
        valid_q <= 1'b0;
      end else if (sample_valid) begin
        last_q  <= sample;
        valid_q <= 1'b1;
        if (peak_start || (sample_wide < min_wide)) begin
          min_q <= sample;
        end
        if (peak_start || (sample_wide > max_wide)) begin
          max_q <= sample;
        end
      end else if (cfg.clr_peak[input_idx]) begin
        min_q   <= '0;
        max_q   <= '0;
        valid_q <= 1'b0;
      end
    end

    assign cfg.last[input_idx] = last_q;
    assign cfg.peak_min[input_idx] = min_q;
    assign cfg.peak_max[input_idx] = max_q;
    assign cfg.peak_valid[input_idx] = valid_q;

    for (genvar side = LIMIT_LO; side <= LIMIT_HI; side++) begin : g_limit
      localparam int unsigned LIMIT_IDX = side * HK_INPUTS + input_idx;

      elver_hkmon_limit #(
          .IS_HIGH(side == LIMIT_HI)
      ) u_limit (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .en_i          (cfg.lim_en[LIMIT_IDX]),
          .sample_valid_i(sample_valid),
          .sample_i      (sample_wide),
          .limit_i       ((side == LIMIT_HI) ? high_wide : low_wide),
          .hyst_i        (cfg.hyst[input_idx]),
          .persist_i     (cfg.persist[input_idx]),
          .count_clr_i   (cfg.clr_count[LIMIT_IDX]),
          .onset_o       (cfg.onset[LIMIT_IDX]),
          .active_o      (cfg.active[LIMIT_IDX]),
          .count_o       (cfg.vcount[LIMIT_IDX])
      );
    end
  end

endmodule
