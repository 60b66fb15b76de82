// Behavioral ADC front end: eight science channels and four housekeeping
// inputs behind HK_SEL, sharing one bus through active-low output enables.
module tb_adc #(
    parameter int unsigned CONV_CYCLES = 16,
    parameter int unsigned NUM_CH = 8,
    parameter int unsigned SAMPLE_W = 14,
    // Output-enable and data-valid delay after the clock edge that moves the
    // enables; keeps the bus off the clock grid.
    parameter time DRIVE_DELAY = 3000
) (
    input  logic                clk_i,
    input  logic                clear_i,
    // Conversion in flight is cancelled when the sequencer stops.
    input  logic                stop_i,
    input  logic [  NUM_CH-1:0] oeb_ch_ni,
    input  logic                oeb_hk_ni,
    input  logic [         1:0] hk_sel_i,
    input  logic                smpclk_i,
    output logic [SAMPLE_W-1:0] data_o
);

  localparam int unsigned NUM_SRC = NUM_CH + 4;

  logic [SAMPLE_W-1:0] source_value[NUM_SRC];
  int unsigned contention_count;
  int unsigned undriven_capture_count;
  int unsigned capture_count;
  // Every capture in order: the source on the bus and its value, for checks
  // of the streamed samples that do not go through the model.
  int capture_src[$];
  logic [SAMPLE_W-1:0] capture_value[$];

  logic smpclk_prev;
  int conv_age;  // edges since the sample-clock rise, -1 when none pending
  int driving_src;  // source on the bus in the current cycle, -1 none
  int enabled_count;

  function automatic int count_enabled();
    int total = 0;
    for (int i = 0; i < NUM_CH; i++) if (!oeb_ch_ni[i]) total++;
    if (!oeb_hk_ni) total++;
    return total;
  endfunction

  function automatic int enabled_source();
    for (int i = 0; i < NUM_CH; i++) if (!oeb_ch_ni[i]) return i;
    if (!oeb_hk_ni) return NUM_CH + int'(hk_sel_i);
    return -1;
  endfunction

  initial begin
    data_o = '0;
    smpclk_prev = 1'b0;
    conv_age = -1;
    driving_src = -1;
    contention_count = 0;
    undriven_capture_count = 0;
    capture_count = 0;
    for (int i = 0; i < NUM_SRC; i++) source_value[i] = '0;
  end

  always @(posedge clear_i) begin
    contention_count = 0;
    undriven_capture_count = 0;
    capture_count = 0;
    conv_age = -1;
    capture_src.delete();
    capture_value.delete();
  end

  // The design registers the bus on the capture edge with the value driven
  // in the cycle before it, so the check looks at the previous cycle's
  // driver, sampled before this edge moves anything.
  always @(posedge clk_i) begin
    if (conv_age >= 0) begin
      conv_age++;
      if (conv_age == CONV_CYCLES) begin
        conv_age = -1;
        capture_count++;
        capture_src.push_back(driving_src);
        capture_value.push_back(data_o);
        if (driving_src < 0 && !clear_i) begin
          undriven_capture_count++;
          $display("ADC: capture edge at %0t with no source driving the bus", $time);
        end
      end
    end
    #(DRIVE_DELAY);
    if (stop_i || clear_i) conv_age = -1;
    if (smpclk_i && !smpclk_prev) begin
      // A new conversion result for every source at each sample-clock rise.
      for (int i = 0; i < NUM_SRC; i++) source_value[i] = SAMPLE_W'($urandom);
      conv_age = 0;
    end
    smpclk_prev   = smpclk_i;
    enabled_count = count_enabled();
    if (enabled_count > 1 && !clear_i) begin
      contention_count++;
      $display("ADC: bus contention at %0t, %0d enables low", $time, enabled_count);
    end
    if (enabled_count == 1) begin
      driving_src = enabled_source();
      data_o = source_value[driving_src];
    end else begin
      driving_src = -1;
      // Floating bus: a junk value that the capture must never rely on.
      data_o = SAMPLE_W'($urandom);
    end
  end

endmodule
