// ADC bus port: one-hot active-low output enables with break-before-make,
// housekeeping mux select, sample-clock waveform and bus capture
// CONV_CYCLES edges after the sample-clock rising edge.
module elver_adc_port
  import elver_pkg::*;
#(
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
           elver_adc_if.port                adc,
    input  logic             [SAMPLE_W-1:0] adc_data_i,
    output logic             [  NUM_CH-1:0] adc_oeb_ch_no,
    output logic                            adc_oeb_hk_no,
    output logic             [         1:0] adc_hk_sel_o,
    output logic                            adc_smpclk_o
);

  localparam int unsigned CONV_CNT_W = $clog2(CONV_CYCLES_P);
  localparam logic [CONV_CNT_W-1:0] SMPCLK_LAST = CONV_CNT_W'(CONV_CYCLES_P / 2 - 1);
  localparam logic [CONV_CNT_W-1:0] CAPTURE_LAST = CONV_CNT_W'(CONV_CYCLES_P - 1);

  logic [     SRC_W-1:0] cur_src_q;
  logic                  enable_pending_q;
  logic [    NUM_CH-1:0] oeb_ch_q;
  logic                  oeb_hk_q;
  logic [           1:0] hk_sel_q;
  logic                  smpclk_q;
  logic                  conv_active_q;
  logic [CONV_CNT_W-1:0] conv_count_q;
  logic                  sample_valid_q;
  logic [  SAMPLE_W-1:0] sample_data_q;
  logic                  sel_change;
  logic                  sel_is_ch;
  logic                  sel_is_hk;
  logic                  cur_is_ch;
  logic                  capture_now;

  // Source encoding: 0..7 science channels, 8..11 housekeeping inputs; any
  // other code enables nothing.
  assign sel_is_ch   = adc.sel_src < SRC_HK0;
  assign sel_is_hk   = (adc.sel_src >= SRC_HK0) && (adc.sel_src < SRC_HK0 + SRC_W'(4));
  assign cur_is_ch   = cur_src_q < SRC_HK0;
  assign sel_change  = adc.sel_req && (adc.sel_src != cur_src_q);
  assign capture_now = conv_active_q && (conv_count_q == CAPTURE_LAST);

  // Output enables. Each edge either releases every enable or, one edge
  // after a source change that nothing overrode, drives low the single
  // enable decoded from cur_src_q; so at most one enable is ever low.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_src_q        <= SRC_NONE;
      enable_pending_q <= 1'b0;
      oeb_ch_q         <= '1;
      oeb_hk_q         <= 1'b1;
      hk_sel_q         <= '0;
    end else if (adc.safe) begin
      cur_src_q        <= SRC_NONE;
      enable_pending_q <= 1'b0;
      oeb_ch_q         <= '1;
      oeb_hk_q         <= 1'b1;
    end else if (sel_change) begin
      cur_src_q        <= adc.sel_src;
      enable_pending_q <= sel_is_ch || sel_is_hk;
      oeb_ch_q         <= '1;
      oeb_hk_q         <= 1'b1;
      if (sel_is_hk) begin
        hk_sel_q <= adc.sel_src[1:0];
      end
    end else if (enable_pending_q) begin
      enable_pending_q <= 1'b0;
      if (cur_is_ch) begin
        oeb_ch_q <= ~(NUM_CH'(1) << cur_src_q[SRC_W-2:0]);
      end else begin
        oeb_hk_q <= 1'b0;
      end
    end
  end

  // Sample clock high for CONV_CYCLES/2 cycles from the issue edge; the bus
  // is registered on the issue edge plus CONV_CYCLES.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      smpclk_q       <= 1'b0;
      conv_active_q  <= 1'b0;
      conv_count_q   <= '0;
      sample_valid_q <= 1'b0;
      sample_data_q  <= '0;
    end else if (adc.safe) begin
      smpclk_q       <= 1'b0;
      conv_active_q  <= 1'b0;
      conv_count_q   <= '0;
      sample_valid_q <= 1'b0;
    end else if (adc.sample_req) begin
      smpclk_q       <= 1'b1;
      conv_active_q  <= 1'b1;
      conv_count_q   <= '0;
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= capture_now;
      if (conv_active_q) begin
        conv_count_q <= conv_count_q + 1'b1;
        if (conv_count_q == SMPCLK_LAST) begin
          smpclk_q <= 1'b0;
        end
      end
      if (capture_now) begin
        conv_active_q <= 1'b0;
        sample_data_q <= adc_data_i;
      end
    end
  end

  assign adc.cur_src      = cur_src_q;
  assign adc.sample_valid = sample_valid_q;
  assign adc.sample_data  = sample_data_q;
  assign adc_oeb_ch_no    = oeb_ch_q;
  assign adc_oeb_hk_no    = oeb_hk_q;
  assign adc_hk_sel_o     = hk_sel_q;
  assign adc_smpclk_o     = smpclk_q;

endmodule
