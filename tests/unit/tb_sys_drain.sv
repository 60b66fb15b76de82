// System-top bench of the drain engine: a program loaded over SPI captures
// samples and time stamps, the drain engine writes them to an AHB memory
// model; records and sequencer pins are compared with the C reference
// model, with an owner switch while streaming, a drain ERROR, ABORT,
// CLEAR_FIFO and a full ring.
module tb_sys_drain;
  import elver_pkg::*;

  localparam int unsigned CLK_HALF_PS = 10_172;
  localparam int unsigned SEED = 32'h5eed_5d01;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_REPORTS = 10;
  // Sequencer pins of the model's packed word that the system top shares
  // with elver_top; MISO and CAP_AVAIL differ by design while the drain
  // engine owns the FIFO (the model has no drain engine).
  localparam logic [21:0] PIN_COMPARE_MASK = 22'h1EFFFF;

  // Drain engine registers (drain engine specification, section 3).
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_IRQ_EN = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_RING_BASE = 12'h018;
  localparam logic [11:0] REG_RING_SIZE = 12'h01C;
  localparam logic [11:0] REG_RING_RD = 12'h024;
  localparam logic [11:0] REG_RING_LEVEL = 12'h028;
  localparam logic [11:0] REG_ERR_ADDR = 12'h034;
  localparam logic [11:0] REG_FIFO_STAT = 12'h038;
  localparam logic [31:0] CTRL_EN = 32'h1;
  localparam logic [31:0] CTRL_OWNER = 32'h2;
  localparam logic [31:0] CTRL_ERR_CLR = 32'h8;
  localparam logic [31:0] RING_BASE = 32'h0040_0000;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_ERROR = 2'b01;
  localparam logic [1:0] RESP_RETRY = 2'b10;

  import "DPI-C" function void elver_model_init(
    input int conv_cycles,
    input int dac_frame_len,
    input int dac_div,
    input int fine_div
  );
  import "DPI-C" function int elver_model_step(
    input int rst_n,
    input int spi_sck,
    input int spi_cs_n,
    input int spi_mosi,
    input int trig,
    input int adc_data
  );
  import "DPI-C" function int elver_model_push(
    output int tag,
    output int payload,
    output int pair
  );

  // ------------------------------------------------------------ the DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic spi_sck = 1'b0, spi_cs_n = 1'b1, spi_mosi = 1'b0, spi_miso, spi_miso_oe;
  logic jtag_tdo, jtag_tdo_oe;
  logic trig = 1'b0;
  logic [13:0] adc_data = '0;
  logic [7:0] oeb_ch;
  logic oeb_hk, smpclk, dac_sdo, dac_sck, dac_sync_n, dac_cal_en;
  logic [1:0] hk_sel;
  logic running, error_pin, fail_pin, cap_avail;
  logic hbusreq, hlock, hgrant, hwrite, hready;
  logic [1:0] htrans, hresp;
  logic [2:0] hburst, hsize;
  logic [31:0] haddr, hwdata;
  logic [3:0] hprot;
  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0, pready, pslverr;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0, prdata;
  logic irq;

  elver_sys_top dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .spi_sck_i    (spi_sck),
      .spi_cs_ni    (spi_cs_n),
      .spi_mosi_i   (spi_mosi),
      .spi_miso_o   (spi_miso),
      .spi_miso_oe_o(spi_miso_oe),
      .jtag_tck_i   (1'b0),
      .jtag_tms_i   (1'b1),
      .jtag_tdi_i   (1'b0),
      .jtag_trst_ni (1'b0),
      .jtag_tdo_o   (jtag_tdo),
      .jtag_tdo_oe_o(jtag_tdo_oe),
      .trig_i       (trig),
      .adc_data_i   (adc_data),
      .adc_oeb_ch_no(oeb_ch),
      .adc_oeb_hk_no(oeb_hk),
      .adc_hk_sel_o (hk_sel),
      .adc_smpclk_o (smpclk),
      .dac_sdo_o    (dac_sdo),
      .dac_sck_o    (dac_sck),
      .dac_sync_no  (dac_sync_n),
      .dac_cal_en_o (dac_cal_en),
      .running_o    (running),
      .error_o      (error_pin),
      .fail_o       (fail_pin),
      .cap_avail_o  (cap_avail),
      .ahb_hbusreq_o(hbusreq),
      .ahb_hlock_o  (hlock),
      .ahb_hgrant_i (hgrant),
      .ahb_htrans_o (htrans),
      .ahb_hburst_o (hburst),
      .ahb_hsize_o  (hsize),
      .ahb_haddr_o  (haddr),
      .ahb_hwrite_o (hwrite),
      .ahb_hwdata_o (hwdata),
      .ahb_hprot_o  (hprot),
      .ahb_hready_i (hready),
      .ahb_hresp_i  (hresp),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_prdata_o (prdata),
      .apb_pready_o (pready),
      .apb_pslverr_o(pslverr),
      .irq_o        (irq)
  );

  always #(CLK_HALF_PS) clk = ~clk;

  longint unsigned cycle = 0;
  int unsigned mismatches = 0;

  function automatic void fail(string text);
    mismatches++;
    if (mismatches <= MAX_REPORTS) $display("FAIL tb_sys_drain: cycle %0d: %s", cycle, text);
  endfunction

  // ------------------------------------------------- reference model
  // Stepped on every edge with the pins the design samples on it; every
  // record the sequencer pushes is kept in order.
  logic [35:0] model_records[$];  // tag, payload
  int unsigned model_pairs = 0;
  int exp_pins = 0;
  always @(posedge clk) begin
    int tag, payload, pair;
    exp_pins = elver_model_step(int'(rst_n), int'(spi_sck), int'(spi_cs_n), int'(spi_mosi),
                                int'(trig), int'(adc_data));
    if (elver_model_push(tag, payload, pair) != 0) begin
      model_records.push_back({4'(tag), 32'(payload)});
      if (pair == 1) model_pairs++;
    end
  end

  // Every sequencer pin on every cycle (zero-jitter check at the system top).
  always @(negedge clk) begin
    logic [21:0] actual;
    cycle++;
    adc_data <= 14'($urandom);
    actual = {
      cap_avail,
      fail_pin,
      error_pin,
      running,
      spi_miso_oe,
      spi_miso,
      dac_cal_en,
      dac_sync_n,
      dac_sck,
      dac_sdo,
      smpclk,
      hk_sel,
      oeb_hk,
      oeb_ch
    };
    if (rst_n && ((actual ^ 22'(exp_pins)) & PIN_COMPARE_MASK) != 0)
      fail($sformatf(
           "pins %h, model %h", actual & PIN_COMPARE_MASK, 22'(exp_pins) & PIN_COMPARE_MASK));
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL tb_sys_drain: watchdog after %0d cycles", WATCHDOG_CYCLES);
      $finish;
    end
  end

  // ------------------------------------------- AHB slave and arbiter
  // Random wait states (0 .. 3), rare RETRY, one directed ERROR; grant
  // 0 .. 3 cycles after HBUSREQ.
  logic [31:0] mem[int unsigned];
  bit dp_active = 1'b0;
  logic [31:0] dp_addr;
  int unsigned dp_cycles, dp_wait;
  logic [1:0] dp_resp;
  int unsigned req_run = 0, grant_delay = 0;
  int error_after = -1;
  int unsigned retry_pm = 20;
  int unsigned seen_retry = 0, seen_error = 0;
  // The bus of the cycle before the last edge.
  logic hready_q, hbusreq_q;
  logic [1:0] htrans_q, hresp_q;
  logic [31:0] haddr_q, hwdata_q;

  always @(negedge clk) begin
    // The edge just passed (values of the cycle before it were stable).
    if (!rst_n) begin
      dp_active = 1'b0;
      req_run   = 0;
    end else begin
      if (hready_q) begin
        if (dp_active && hresp_q == RESP_OKAY) mem[dp_addr] = hwdata_q;
        dp_active = htrans_q[1];
        if (dp_active) begin
          dp_addr   = haddr_q;
          dp_cycles = 0;
          dp_wait   = $urandom_range(3, 0);
          dp_resp   = RESP_OKAY;
          if (error_after == 0) begin
            dp_resp = RESP_ERROR;
            seen_error++;
          end else if ($urandom_range(999, 0) < retry_pm) begin
            dp_resp = RESP_RETRY;
            seen_retry++;
          end
          if (error_after >= 0) error_after--;
        end
      end else if (dp_active) begin
        dp_cycles++;
      end
      if (hbusreq_q) req_run++;
      else begin
        req_run = 0;
        grant_delay = $urandom_range(3, 0);
      end
    end
    if (dp_active && dp_cycles < dp_wait) begin
      hready = 1'b0;
      hresp  = RESP_OKAY;
    end else if (dp_active && dp_resp != RESP_OKAY) begin
      hready = dp_cycles > dp_wait;
      hresp  = dp_resp;
    end else begin
      hready = 1'b1;
      hresp  = RESP_OKAY;
    end
    hgrant = hbusreq && req_run >= grant_delay;
  end

  always @(posedge clk) begin
    hready_q  <= hready;
    hresp_q   <= hresp;
    htrans_q  <= htrans;
    haddr_q   <= haddr;
    hwdata_q  <= hwdata;
    hbusreq_q <= hbusreq;
  end

  // ---------------------------------------------------- APB driver
  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, output logic [31:0] rdata,
                     output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (!pready) fail($sformatf("APB %h: PREADY low in the access phase", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, rdata, err);
    if (err) fail($sformatf("APB write %h = %h refused", addr, data));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb(1'b0, addr, '0, rdata, err);
    if (err) fail($sformatf("APB read %h refused", addr));
  endtask

  // ------------------------------------------------------ SPI host
  // Mode 0 at SCK = clk/4 on the core clock grid (pins change between
  // edges): CS setup 4 cycles, SCK high 2 and low 2, CS high 4.
  byte unsigned spi_rx[$];

  task automatic spi_frame(byte unsigned tx[$]);
    spi_rx.delete();
    @(negedge clk);
    spi_cs_n = 1'b0;
    repeat (4) @(negedge clk);
    foreach (tx[i]) begin
      byte unsigned rx;
      for (int b = 7; b >= 0; b--) begin
        spi_mosi = tx[i][b];
        repeat (2) @(negedge clk);
        rx[b]   = spi_miso;
        spi_sck = 1'b1;
        repeat (2) @(negedge clk);
        spi_sck = 1'b0;
      end
      spi_rx.push_back(rx);
    end
    repeat (2) @(negedge clk);
    spi_cs_n = 1'b1;
    spi_mosi = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic write_word(int unsigned addr, logic [23:0] word);
    spi_frame('{CMD_WRITE_WORD, 8'(addr), word[23:16], word[15:8], word[7:0]});
  endtask

  task automatic load_program(logic [23:0] words[$]);
    foreach (words[i]) write_word(i, words[i]);
  endtask

  task automatic run_program();
    spi_frame('{CMD_RUN});
  endtask

  task automatic wait_stop();
    while (running) @(negedge clk);
  endtask

  // Host streaming: one frame of count records; the valid ones are kept.
  logic [35:0] host_records[$];
  int unsigned host_zero_records = 0;
  task automatic stream(int unsigned count);
    byte unsigned tx[$];
    tx.push_back(CMD_STREAM);
    for (int i = 0; i < int'(1 + 5 * count); i++) tx.push_back(8'h00);
    spi_frame(tx);
    for (int r = 0; r < int'(count); r++) begin
      logic [39:0] rec;
      for (int k = 0; k < 5; k++) rec = {rec[31:0], spi_rx[2+5*r+k]};
      if (rec[35]) host_records.push_back({rec[39:36], rec[31:0]});
      else begin
        host_zero_records++;
        if (rec != '0) fail($sformatf("streamed record %h without VALID is not all zero", rec));
      end
    end
  endtask

  // -------------------------------------------- ring read by software
  // Every record in the ring, in order: {tag, flags, sequence, payload}.
  logic [63:0] ring_records[$];
  int unsigned ring_slots = 64;
  task automatic read_ring();
    logic [31:0] level, rd, word0, word1;
    int unsigned idx;
    bit wrap;
    apb_read(REG_RING_LEVEL, level);
    apb_read(REG_RING_RD, rd);
    idx  = rd[15:0];
    wrap = rd[16];
    for (int i = 0; i < int'(level); i++) begin
      word0 = mem.exists(RING_BASE + 8 * idx) ? mem[RING_BASE+8*idx] : 32'hxxxx_xxxx;
      word1 = mem.exists(RING_BASE + 8 * idx + 4) ? mem[RING_BASE+8*idx+4] : 32'hxxxx_xxxx;
      ring_records.push_back({word0, word1});
      idx++;
      if (idx == 8 * ring_slots) begin
        idx  = 0;
        wrap = !wrap;
      end
    end
    if (level != 0) apb_write(REG_RING_RD, {15'b0, wrap, 16'(idx)});
  endtask

  task automatic wait_drain_idle();
    logic [31:0] status;
    int unsigned tries = 0;
    do begin
      repeat (50) @(negedge clk);
      read_ring();
      apb_read(REG_STATUS, status);
      tries++;
    end while ((status[0] || status[4] || cap_avail) && tries < 2000);
    if (tries >= 2000) fail("the drain engine never became idle");
    read_ring();
  endtask

  // Every model record, in order, appears once: in the ring (VALID, the
  // next sequence number, DROPPED clear) or in the host stream.
  int unsigned next_seq = 0;
  task automatic compare_records(string phase, int unsigned expect_host_min);
    int unsigned from_ring = 0, from_host = 0;
    while (model_records.size() > 0) begin
      logic [35:0] want;
      want = model_records.pop_front();
      if (ring_records.size() > 0 && ring_records[0][63:60] == want[35:32]
          && ring_records[0][31:0] == want[31:0]) begin
        logic [63:0] got;
        got = ring_records.pop_front();
        if (got[59:56] != 4'b1000)
          fail($sformatf("%s: ring record flags %b, VALID only expected", phase, got[59:56]));
        if (got[55:32] != 24'(next_seq))
          fail($sformatf("%s: ring record sequence %0d, %0d expected", phase, got[55:32], next_seq
               ));
        next_seq = got[55:32] + 1;
        from_ring++;
      end else if (host_records.size() > 0 && host_records[0] == want) begin
        void'(host_records.pop_front());
        from_host++;
      end else begin
        fail($sformatf(
             "%s: model record tag %0d payload %h missing (ring next %h, host next %h)",
             phase,
             want[35:32],
             want[31:0],
             ring_records.size() ? ring_records[0] : 64'h0,
             host_records.size() ? host_records[0] : 36'h0
             ));
        break;
      end
    end
    if (ring_records.size() != 0 || host_records.size() != 0)
      fail($sformatf(
           "%s: %0d ring and %0d host records not from the model",
           phase,
           ring_records.size(),
           host_records.size()
           ));
    if (from_host < expect_host_min)
      fail($sformatf(
           "%s: %0d records streamed to the host, at least %0d expected",
           phase,
           from_host,
           expect_host_min
           ));
    $display("phase %s: %0d records to memory, %0d to the host", phase, from_ring, from_host);
    model_records.delete();
    ring_records.delete();
    host_records.delete();
  endtask

  // After a host CLEAR_FIFO the ring holds the model records in order with
  // those cleared left out; a cleared record that had been taken keeps its
  // sequence number used (drain engine specification, section 4).
  task automatic compare_subsequence(string phase);
    int unsigned skipped = 0, lost = 0, kept = 0;
    foreach (ring_records[i]) begin
      logic [63:0] got;
      bit found;
      got = ring_records[i];
      found = 1'b0;
      skipped = 0;
      while (model_records.size() > 0) begin
        logic [35:0] want;
        want = model_records.pop_front();
        if (got[63:60] == want[35:32] && got[31:0] == want[31:0]) begin
          found = 1'b1;
          break;
        end
        skipped++;
      end
      if (!found) begin
        fail($sformatf("%s: ring record %h is not a model record in order", phase, got));
        break;
      end
      if (got[59:56] != 4'b1000) fail($sformatf("%s: ring record flags %b", phase, got[59:56]));
      if (got[55:32] < 24'(next_seq) || got[55:32] - 24'(next_seq) > skipped)
        fail($sformatf(
             "%s: sequence %0d after %0d with %0d records cleared",
             phase,
             got[55:32],
             next_seq,
             skipped
             ));
      next_seq = got[55:32] + 1;
      lost += skipped;
      kept++;
    end
    lost += model_records.size();
    $display("phase %s: %0d records to memory, %0d cleared", phase, kept, lost);
    model_records.delete();
    ring_records.delete();
  endtask

  // SEL CH3; LOOP count: SAMPLE [WAIT gap]; ENDLOOP; TSTAMP; SEL HK1;
  // SAMPLE; HALT.
  function automatic void sample_program(int unsigned count, int unsigned gap,
                                         output logic [23:0] words[$]);
    words.delete();
    words.push_back(24'h400003);
    words.push_back({2'b11, 6'(gap > 0 ? 3 : 2), 16'(count)});
    words.push_back(24'h500000);
    if (gap > 0) words.push_back({4'h1, 20'(gap)});
    words.push_back(24'hA00000);
    words.push_back(24'h900001);
    words.push_back(24'h400009);
    words.push_back(24'h500000);
    words.push_back(24'h900000);
  endfunction

  initial begin
    logic [23:0] program_words[$];
    logic [31:0] value;
    void'($urandom(SEED));
    elver_model_init(16, 16, 2, 750);
    hgrant = 1'b0;
    hready = 1'b1;
    hresp  = RESP_OKAY;
    rst_n  = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Drain at the sequencer's maximum rate: back-to-back SAMPLE records.
    apb_write(REG_RING_BASE, RING_BASE);
    apb_write(REG_RING_SIZE, ring_slots);
    apb_write(REG_IRQ_EN, 32'h6);
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
    sample_program(300, 0, program_words);
    load_program(program_words);
    run_program();
    wait_stop();
    wait_drain_idle();
    apb_read(REG_FIFO_STAT, value);
    if (value[24] || value[15:0] != 0) fail($sformatf("FIFO overflow: FIFO_STAT %h", value));
    apb_read(REG_IRQ_STATUS, value);
    if (!value[2]) fail("no FLUSH_DONE after the sequencer stopped");
    apb_write(REG_IRQ_STATUS, 32'h7);
    compare_records("back-to-back SAMPLE", 0);

    // Owner switch while the host streams: the host takes the FIFO over in
    // the middle of the run and gives it back.
    sample_program(120, 60, program_words);
    load_program(program_words);
    run_program();
    repeat (2000) @(negedge clk);
    fork
      stream(150);
      begin
        repeat (1500) @(negedge clk);
        apb_write(REG_CTRL, CTRL_EN);
        repeat (4000) @(negedge clk);
        apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
      end
    join
    wait_stop();
    wait_drain_idle();
    stream(4);
    compare_records("owner switch while streaming", 10);
    if (host_zero_records == 0) fail("the host never saw an all-zero record while the drain owned");

    // ERROR on a data phase: rewind, STATUS.ERROR and irq_o, then recovery
    // with ERR_CLR and nothing lost or repeated.
    sample_program(100, 100, program_words);
    load_program(program_words);
    apb_write(REG_IRQ_STATUS, 32'h7);
    apb_write(REG_IRQ_EN, 32'h2);
    error_after = 37;
    run_program();
    while (!irq) @(negedge clk);
    apb_read(REG_STATUS, value);
    if (!value[2]) fail("STATUS.ERROR not set after an ERROR response");
    apb_read(REG_ERR_ADDR, value);
    if (value < RING_BASE || value >= RING_BASE + 64 * ring_slots)
      fail($sformatf("ERR_ADDR %h outside the ring", value));
    repeat (300) @(negedge clk);
    apb_write(REG_IRQ_STATUS, 32'h7);
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
    wait_stop();
    wait_drain_idle();
    if (seen_error == 0) fail("no ERROR response was given");
    compare_records("drain ERROR and recovery", 0);

    // ABORT in the middle of a run: the sequencer stop flushes the remainder
    // (drain engine specification, section 10).
    sample_program(60, 100, program_words);
    load_program(program_words);
    run_program();
    repeat (3000 + $urandom_range(200, 0)) @(negedge clk);
    spi_frame('{CMD_ABORT});
    if (running) fail("still running after ABORT");
    wait_drain_idle();
    apb_read(REG_IRQ_STATUS, value);
    if (!value[2]) fail("no FLUSH_DONE after ABORT");
    apb_write(REG_IRQ_STATUS, 32'h7);
    compare_records("ABORT", 0);

    // Host CLEAR_FIFO while the engine collects: it reaches the engine as
    // cap_flush_i; the ring keeps the other records in order.
    sample_program(200, 0, program_words);
    load_program(program_words);
    run_program();
    repeat (1000 + $urandom_range(17, 0)) @(negedge clk);
    spi_frame('{CMD_CLEAR_FIFO});
    wait_stop();
    wait_drain_idle();
    compare_subsequence("host CLEAR_FIFO");

    // Full ring of one slot, nothing read until the program ends: 8 records
    // in the ring, 64 in the FIFO, the rest dropped (sequencer
    // specification section 8), then every kept record in order.
    apb_write(REG_CTRL, 32'h0);
    repeat (20) @(negedge clk);
    ring_slots = 1;
    apb_write(REG_RING_BASE, RING_BASE);
    apb_write(REG_RING_SIZE, ring_slots);
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
    sample_program(100, 0, program_words);
    load_program(program_words);
    run_program();
    wait_stop();
    repeat (200) @(negedge clk);
    apb_read(REG_FIFO_STAT, value);
    // 8 + 64 of the 103 records (100 samples, a TSTAMP pair and the HK
    // sample) are kept; the rest are dropped.
    if (!value[24] || value[15:0] != 103 - 72)
      fail($sformatf("full ring: FIFO_STAT %h, overflow and %0d dropped expected", value, 103 - 72
           ));
    wait_drain_idle();
    while (model_records.size() > 72) void'(model_records.pop_back());
    compare_records("full ring", 0);

    $display("RETRY responses %0d, ERROR responses %0d", seen_retry, seen_error);
    if (mismatches == 0) $display("PASS tb_sys_drain");
    else $display("FAIL tb_sys_drain: %0d mismatches", mismatches);
    $finish;
  end

endmodule
