// Gate-level bench of elver-seq: applies the per-cycle stimulus of a trace
// written by the C reference model (tests/gls/gls_trace.c) to elver_top,
// netlist or RTL, from X, and compares every output pin on every cycle after
// the first reset edge with the pins the model expects.
`timescale 1ns / 1ps
module tb_gls;

  localparam real ClkPeriodNs = 20.345;
  localparam int NumPins = 22;
  localparam int TraceFields = 7;

  logic clk_i;
  logic rst_ni;
  logic spi_sck_i;
  logic spi_cs_ni;
  logic spi_mosi_i;
  logic trig_i;
  logic [13:0] adc_data_i;
  wire spi_miso_o;
  wire spi_miso_oe_o;
  wire [7:0] adc_oeb_ch_no;
  wire adc_oeb_hk_no;
  wire [1:0] adc_hk_sel_o;
  wire adc_smpclk_o;
  wire dac_sdo_o;
  wire dac_sck_o;
  wire dac_sync_no;
  wire dac_cal_en_o;
  wire running_o;
  wire error_o;
  wire fail_o;
  wire cap_avail_o;

  elver_top dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (spi_sck_i),
      .spi_cs_ni    (spi_cs_ni),
      .spi_mosi_i   (spi_mosi_i),
      .spi_miso_o   (spi_miso_o),
      .spi_miso_oe_o(spi_miso_oe_o),
      .trig_i       (trig_i),
      .adc_data_i   (adc_data_i),
      .adc_oeb_ch_no(adc_oeb_ch_no),
      .adc_oeb_hk_no(adc_oeb_hk_no),
      .adc_hk_sel_o (adc_hk_sel_o),
      .adc_smpclk_o (adc_smpclk_o),
      .dac_sdo_o    (dac_sdo_o),
      .dac_sck_o    (dac_sck_o),
      .dac_sync_no  (dac_sync_no),
      .dac_cal_en_o (dac_cal_en_o),
      .running_o    (running_o),
      .error_o      (error_o),
      .fail_o       (fail_o),
      .cap_avail_o  (cap_avail_o)
  );

  // Packed as the model's pin enumeration (tests/model/elver_model.h).
  wire [NumPins-1:0] actual_pins = {
    cap_avail_o,
    fail_o,
    error_o,
    running_o,
    spi_miso_oe_o,
    spi_miso_o,
    dac_cal_en_o,
    dac_sync_no,
    dac_sck_o,
    dac_sdo_o,
    adc_smpclk_o,
    adc_hk_sel_o,
    adc_oeb_hk_no,
    adc_oeb_ch_no
  };

  initial clk_i = 1'b0;
  always #(ClkPeriodNs / 2.0) clk_i = ~clk_i;

  integer trace_fd;
  integer fields;
  integer cycle_no;
  integer mismatches;
  integer unknown_cycles;
  integer trace_rst;
  integer trace_sck;
  integer trace_cs_n;
  integer trace_mosi;
  integer trace_trig;
  integer trace_adc;
  integer trace_pins;
  reg [NumPins-1:0] expected_pins;
  reg checking;
  reg [8*256-1:0] trace_path;

  initial begin
    if (!$value$plusargs("trace=%s", trace_path)) begin
      $display("FAIL tb_gls: no +trace=FILE");
      $finish;
    end
    trace_fd = $fopen(trace_path, "r");
    if (trace_fd == 0) begin
      $display("FAIL tb_gls: cannot open the trace %0s", trace_path);
      $finish;
    end
    cycle_no = 0;
    mismatches = 0;
    unknown_cycles = 0;
    checking = 1'b0;
    // Each trace line holds the inputs sampled on one rising edge and the
    // pins the model expects after it: apply on the falling edge before, compare
    // on the falling edge after.
    forever begin
      @(negedge clk_i);
      if (checking) begin
        if ((^actual_pins) === 1'bx) begin
          unknown_cycles = unknown_cycles + 1;
        end
        if (actual_pins !== expected_pins) begin
          mismatches = mismatches + 1;
          if (mismatches <= 10) begin
            $display("cycle %0d: pins expected %06h actual %06h", cycle_no - 1, expected_pins,
                     actual_pins);
          end
        end
      end
      fields = $fscanf(
          trace_fd,
          "%h %h %h %h %h %h %h\n",
          trace_rst,
          trace_sck,
          trace_cs_n,
          trace_mosi,
          trace_trig,
          trace_adc,
          trace_pins
      );
      if (fields != TraceFields) begin
        if (!$feof(trace_fd) || cycle_no == 0) begin
          $display("FAIL tb_gls: trace line %0d does not parse", cycle_no + 1);
        end else if (mismatches == 0 && unknown_cycles == 0) begin
          $display("PASS tb_gls (%0d cycles, every pin known and as the model expects)", cycle_no);
        end else begin
          $display("FAIL tb_gls: %0d cycles, %0d mismatching, %0d with an unknown pin", cycle_no,
                   mismatches, unknown_cycles);
        end
        $finish;
      end
      rst_ni = trace_rst[0];
      spi_sck_i = trace_sck[0];
      spi_cs_ni = trace_cs_n[0];
      spi_mosi_i = trace_mosi[0];
      trig_i = trace_trig[0];
      adc_data_i = trace_adc[13:0];
      expected_pins = trace_pins[NumPins-1:0];
      // From the first reset edge on, every flop that drives a pin is reset.
      if (trace_rst == 0) begin
        checking = 1'b1;
      end
      cycle_no = cycle_no + 1;
    end
  end

endmodule
