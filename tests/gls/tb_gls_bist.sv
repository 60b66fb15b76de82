// Gate-level bench of the memory BIST in elver_sys_top, netlist or RTL,
// from X: over APB (region 0x3000, memory BIST page, section 4) it runs March
// C- on each memory alone and on both, at every background alone and all
// three, and expects a pass with no fail, the page's test time and every
// APB and status output known after the first reset edge.
`timescale 1ns / 1ps
module tb_gls_bist;

  localparam real ClkPeriodNs = 20.345;
  localparam integer WatchdogCycles = 200000;
  // System APB map (system page, section 5) and the BIST registers.
  localparam [15:0] MbistBase = 16'h3000;
  localparam [15:0] RegCtrl = MbistBase + 16'h000;
  localparam [15:0] RegCfg = MbistBase + 16'h004;
  localparam [15:0] RegPause = MbistBase + 16'h008;
  localparam [15:0] RegStatus = MbistBase + 16'h00C;
  localparam [15:0] RegFailCount = MbistBase + 16'h010;
  localparam [15:0] RegFirstFail = MbistBase + 16'h014;
  localparam [15:0] RegFailBitsLo = MbistBase + 16'h018;
  localparam [15:0] RegFailBitsHi = MbistBase + 16'h01C;
  localparam [15:0] RegResult = MbistBase + 16'h028;
  localparam [31:0] CfgReset = 32'h0000_0073;
  // STATUS fields.
  localparam integer StBusy = 0;
  localparam integer StDone = 1;
  localparam integer StProgPass = 4;
  localparam integer StCapPass = 5;
  // Start cycle to DONE, one background: s + 642; each more background adds
  // 640 (memory BIST page, section 6).
  localparam integer OneBackgroundCycles = 642;
  localparam integer BackgroundCycles = 640;

  logic clk_i;
  logic rst_ni;
  logic apb_psel_i;
  logic apb_penable_i;
  logic apb_pwrite_i;
  logic [15:0] apb_paddr_i;
  logic [31:0] apb_pwdata_i;
  wire [31:0] apb_prdata_o;
  wire apb_pready_o;
  wire apb_pslverr_o;
  wire spi_miso_o;
  wire spi_miso_oe_o;
  wire jtag_tdo_o;
  wire jtag_tdo_oe_o;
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
  wire ahb_hbusreq_o;
  wire ahb_hlock_o;
  wire [1:0] ahb_htrans_o;
  wire [2:0] ahb_hburst_o;
  wire [2:0] ahb_hsize_o;
  wire [31:0] ahb_haddr_o;
  wire ahb_hwrite_o;
  wire [31:0] ahb_hwdata_o;
  wire [3:0] ahb_hprot_o;
  wire irq_o;

  // No SPI or JTAG host, no AHB slave but an idle bus, no ADC: the
  // sequencer stays idle, as the BIST requires.
  elver_sys_top dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (1'b0),
      .spi_cs_ni    (1'b1),
      .spi_mosi_i   (1'b0),
      .spi_miso_o   (spi_miso_o),
      .spi_miso_oe_o(spi_miso_oe_o),
      .jtag_tck_i   (1'b0),
      .jtag_tms_i   (1'b1),
      .jtag_tdi_i   (1'b1),
      .jtag_trst_ni (1'b0),
      .jtag_tdo_o   (jtag_tdo_o),
      .jtag_tdo_oe_o(jtag_tdo_oe_o),
      .trig_i       (1'b0),
      .adc_data_i   (14'h0),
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
      .cap_avail_o  (cap_avail_o),
      .ahb_hbusreq_o(ahb_hbusreq_o),
      .ahb_hlock_o  (ahb_hlock_o),
      .ahb_hgrant_i (1'b0),
      .ahb_htrans_o (ahb_htrans_o),
      .ahb_hburst_o (ahb_hburst_o),
      .ahb_hsize_o  (ahb_hsize_o),
      .ahb_haddr_o  (ahb_haddr_o),
      .ahb_hwrite_o (ahb_hwrite_o),
      .ahb_hwdata_o (ahb_hwdata_o),
      .ahb_hprot_o  (ahb_hprot_o),
      .ahb_hready_i (1'b1),
      .ahb_hresp_i  (2'b00),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o        (irq_o)
  );

  initial clk_i = 1'b0;
  always #(ClkPeriodNs / 2.0) clk_i = ~clk_i;

  integer cycle_no;
  integer errors;
  integer unknown_cycles;
  integer tests_passed;
  reg checking;

  initial cycle_no = 0;
  always @(posedge clk_i) cycle_no <= cycle_no + 1;

  // From the first reset edge on, the APB slave outputs, the interrupt and
  // the status pins are known in every cycle.
  wire [35:0] watched = {apb_prdata_o, apb_pready_o, apb_pslverr_o, irq_o, running_o};
  always @(negedge clk_i) begin
    if (checking && ((^watched) === 1'bx)) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 5) $display("cycle %0d: unknown output %h", cycle_no, watched);
    end
  end

  initial begin
    #(ClkPeriodNs * WatchdogCycles);
    $display("FAIL tb_gls_bist: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

  // One APB transfer, PREADY in the cycle after the setup phase.
  reg [31:0] read_data;
  reg read_err;
  integer setup_cycle;

  task apb_xfer(input reg write, input reg [15:0] addr, input reg [31:0] data);
    begin
      @(negedge clk_i);
      apb_psel_i = 1'b1;
      apb_penable_i = 1'b0;
      apb_pwrite_i = write;
      apb_paddr_i = addr;
      apb_pwdata_i = data;
      setup_cycle = cycle_no;
      @(negedge clk_i);
      apb_penable_i = 1'b1;
      // Sampled in the middle of the access phase, away from both edges.
      #(ClkPeriodNs / 4.0);
      read_data = apb_prdata_o;
      read_err  = apb_pslverr_o;
      if (apb_pready_o !== 1'b1) begin
        errors = errors + 1;
        $display("FAIL tb_gls_bist: %h: PREADY %b in the access phase", addr, apb_pready_o);
      end
      @(negedge clk_i);
      apb_psel_i = 1'b0;
      apb_penable_i = 1'b0;
      apb_pwrite_i = 1'b0;
      apb_paddr_i = 16'h0;
      apb_pwdata_i = 32'h0;
    end
  endtask

  task expect_read(input reg [15:0] addr, input reg [31:0] value);
    begin
      apb_xfer(1'b0, addr, 32'h0);
      if (read_err !== 1'b0 || read_data !== value) begin
        errors = errors + 1;
        $display("FAIL tb_gls_bist: read %h: %h (PSLVERR %b), expected %h", addr, read_data,
                 read_err, value);
      end
    end
  endtask

  // One test: CFG, START, STATUS polled until DONE; the first read that
  // shows DONE has its setup phase on the page's cycle or up to two later
  // (three cycles per read).
  task run_bist(input reg [1:0] mem, input reg [2:0] bg);
    integer start_cycle;
    integer expected_cycles;
    integer backgrounds;
    reg [31:0] status;
    reg [31:0] pass_bits;
    begin
      backgrounds = bg[0] + bg[1] + bg[2];
      expected_cycles = OneBackgroundCycles + (backgrounds - 1) * BackgroundCycles;
      apb_xfer(1'b1, RegCfg, {25'h0, bg, 2'b00, mem});
      apb_xfer(1'b1, RegCtrl, 32'h1);
      // The access phase of the START write is the start cycle s.
      start_cycle = setup_cycle + 1;
      status = 32'h1;
      while (status[StDone] !== 1'b1 || status[StBusy] !== 1'b0) begin
        apb_xfer(1'b0, RegStatus, 32'h0);
        status = read_data;
        if (cycle_no - start_cycle > expected_cycles + 100) begin
          errors = errors + 1;
          $display("FAIL tb_gls_bist: MEM %b BG %b: no DONE after %0d cycles", mem, bg,
                   cycle_no - start_cycle);
          status = 32'h2;
        end
      end
      if (setup_cycle - start_cycle < expected_cycles
          || setup_cycle - start_cycle > expected_cycles + 2) begin
        errors = errors + 1;
        $display(
            "FAIL tb_gls_bist: MEM %b BG %b: DONE first read %0d cycles after the start, %0d expected",
            mem, bg, setup_cycle - start_cycle, expected_cycles);
      end
      pass_bits = 32'h0;
      pass_bits[StProgPass] = mem[0];
      pass_bits[StCapPass] = mem[1];
      // DONE, the passes, RUN_MEM, RUN_BG; nothing failed, nothing refused.
      expect_read(RegStatus, {17'h0, bg, 2'b00, mem, 2'b00, pass_bits[5:4], 4'b0010});
      expect_read(RegFailCount, 32'h0);
      expect_read(RegFirstFail, 32'h0);
      expect_read(RegFailBitsLo, 32'h0);
      expect_read(RegFailBitsHi, 32'h0);
      expect_read(RegResult, {26'h0, pass_bits[5:4], 4'b0001});
      tests_passed = tests_passed + 1;
    end
  endtask

  initial begin
    errors = 0;
    unknown_cycles = 0;
    tests_passed = 0;
    checking = 1'b0;
    rst_ni = 1'b0;
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    apb_pwrite_i = 1'b0;
    apb_paddr_i = 16'h0;
    apb_pwdata_i = 32'h0;
    @(posedge clk_i);
    @(negedge clk_i);
    checking = 1'b1;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (4) @(negedge clk_i);
    // Reset values.
    expect_read(RegCfg, CfgReset);
    expect_read(RegPause, 32'h0);
    expect_read(RegStatus, 32'h0);
    expect_read(RegResult, 32'h0);
    apb_xfer(1'b1, RegPause, 32'h0);
    // Each memory alone and both, at every background alone and at all
    // three.
    for (integer mem = 1; mem <= 3; mem = mem + 1) begin
      run_bist(mem[1:0], 3'b001);
      run_bist(mem[1:0], 3'b010);
      run_bist(mem[1:0], 3'b100);
      run_bist(mem[1:0], 3'b111);
    end
    if (errors == 0 && unknown_cycles == 0) begin
      $display("PASS tb_gls_bist (%0d tests, %0d cycles, every watched output known)",
               tests_passed, cycle_no);
    end else begin
      $display("FAIL tb_gls_bist: %0d errors, %0d cycles with an unknown output", errors,
               unknown_cycles);
    end
    $finish;
  end

endmodule
