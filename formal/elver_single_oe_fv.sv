// Formal harness: at most one of the nine ADC output enables is low in every
// state of elver_adc_port reachable from reset, with unconstrained requests.
module elver_single_oe_fv
  import elver_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                sel_req,
    input logic [   SRC_W-1:0] sel_src,
    input logic                sample_req,
    input logic                safe,
    input logic [SAMPLE_W-1:0] adc_data_i
);

  logic [NUM_CH-1:0] adc_oeb_ch_no;
  logic              adc_oeb_hk_no;
  logic [       1:0] adc_hk_sel_o;
  logic              adc_smpclk_o;

  elver_adc_if adc_bus ();

  assign adc_bus.sel_req    = sel_req;
  assign adc_bus.sel_src    = sel_src;
  assign adc_bus.sample_req = sample_req;
  assign adc_bus.safe       = safe;

  // Outputs that the property does not read; the instance stays complete.
  logic unused_outputs;
  assign unused_outputs = ^{adc_hk_sel_o, adc_smpclk_o, adc_bus.cur_src, adc_bus.sample_valid,
      adc_bus.sample_data};

  elver_adc_port u_adc_port (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .adc          (adc_bus.port),
      .adc_data_i   (adc_data_i),
      .adc_oeb_ch_no(adc_oeb_ch_no),
      .adc_oeb_hk_no(adc_oeb_hk_no),
      .adc_hk_sel_o (adc_hk_sel_o),
      .adc_smpclk_o (adc_smpclk_o)
  );

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // Enables as active-high bits; at most one set means the vector is zero or
  // a power of two.
  logic [NUM_CH:0] oe_low;
  assign oe_low = ~{adc_oeb_hk_no, adc_oeb_ch_no};

  // Enables of the previous cycle, for break-before-make.
  logic [NUM_CH:0] oe_low_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      oe_low_q <= '0;
    end else begin
      oe_low_q <= oe_low;
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      a_single_oe : assert ((oe_low & (oe_low - 1'b1)) == '0);
      // Break-before-make: an enable goes low only after a cycle with all high.
      a_break_before_make : assert (((oe_low & ~oe_low_q) == '0) || (oe_low_q == '0));
      // Reachability, for the cover task: a channel and the HK enable low.
      c_channel_low : cover (oe_low[NUM_CH-1]);
      c_hk_low : cover (oe_low[NUM_CH]);
    end
  end

endmodule
