// elver-seq system-top bench: elver_sys_top in one build, one scenario per
// run (+scenario=NAME, +scenario=list names them). SPI, JTAG and arbiter
// references predict the command-port events; the C model, fed those events
// and the core hooks, predicts the sequencer pins and pushes on every cycle.
`timescale 1ps / 1ps
module tb_sys;
  import elver_pkg::*;
  import tb_bench_pkg::*;

  localparam longint CLK_HALF_PS = 10173;
  localparam longint CLK_PS = 2 * CLK_HALF_PS;
  localparam int unsigned WATCHDOG_CYCLES = 8_000_000;
  localparam int unsigned MAX_REPORTS = 10;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1455_3001;
  localparam logic [7:0] REFUSAL = 8'hFF;
  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_SPI = 2'd1;
  localparam logic [1:0] OWNER_JTAG = 2'd2;

  logic clk;
  logic done;

  tb_unit_shell #(
      .NAME("tb_sys"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  // SPI host pins and host (tb_bench_pkg).
  tb_spi_if u_spi (.clk(clk));
  assign u_spi.running = running;
  tb_spi_host        spi = new(u_spi, SPI_RANDOM, CLK_PS, CLK_HALF_PS);

  // ------------------------------------------------ design under test
  // Every pin of elver_sys_top and its one instance: a port added to the
  // system top is added here only, its input tied off (or driven by a
  // scenario group), its output declared.
  // --------------------------------------------------------- front ends
  logic              rst_n;
  logic              spi_miso_oe;
  logic              tck;
  logic              tms;
  logic              tdi;
  logic              trst_n;
  logic              tdo;
  logic              tdo_oe;
  logic              trig;
  logic       [13:0] adc_data;
  // --------------------------------------------------- sequencer pins
  logic       [ 7:0] adc_oeb_ch_n;
  logic              adc_oeb_hk_n;
  logic       [ 1:0] adc_hk_sel;
  logic              adc_smpclk;
  logic              dac_sdo;
  logic              dac_sck;
  logic              dac_sync_n;
  logic              dac_cal_en;
  logic              running;
  logic              error_pin;
  logic              fail_pin;
  logic              cap_avail;
  // ------------------------------------------------- AHB master, APB
  logic              ahb_hbusreq;
  logic              ahb_hlock;
  logic              ahb_hgrant;
  logic       [ 1:0] ahb_htrans;
  logic       [ 2:0] ahb_hburst;
  logic       [ 2:0] ahb_hsize;
  logic       [31:0] ahb_haddr;
  logic              ahb_hwrite;
  logic       [31:0] ahb_hwdata;
  logic       [ 3:0] ahb_hprot;
  logic              ahb_hready;
  logic       [ 1:0] ahb_hresp;
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  // The system APB address (system page, section 5): 16 bits; a narrower
  // port of the design takes its low bits.
  logic       [15:0] apb_paddr;
  logic       [31:0] apb_pwdata;
  logic       [31:0] apb_prdata;
  logic              apb_pready;
  logic              apb_pslverr;
  logic              irq;
  // ------------------------------------ HK monitor, time sync, memory BIST
  logic              hk_alarm;
  logic              hk_irq;
  // The time-sync pulse: low unless a scenario group drives it.
  logic              sync_pin = 1'b0;
  logic              tsync_irq;
  logic              tsync_desync;
  logic              bist_irq;

  elver_sys_top u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .spi_sck_i     (u_spi.sck),
      .spi_cs_ni     (u_spi.cs_n),
      .spi_mosi_i    (u_spi.mosi),
      .spi_miso_o    (u_spi.miso),
      .spi_miso_oe_o (spi_miso_oe),
      .jtag_tck_i    (tck),
      .jtag_tms_i    (tms),
      .jtag_tdi_i    (tdi),
      .jtag_trst_ni  (trst_n),
      .jtag_tdo_o    (tdo),
      .jtag_tdo_oe_o (tdo_oe),
      .trig_i        (trig),
      .adc_data_i    (adc_data),
      .adc_oeb_ch_no (adc_oeb_ch_n),
      .adc_oeb_hk_no (adc_oeb_hk_n),
      .adc_hk_sel_o  (adc_hk_sel),
      .adc_smpclk_o  (adc_smpclk),
      .dac_sdo_o     (dac_sdo),
      .dac_sck_o     (dac_sck),
      .dac_sync_no   (dac_sync_n),
      .dac_cal_en_o  (dac_cal_en),
      .running_o     (running),
      .error_o       (error_pin),
      .fail_o        (fail_pin),
      .cap_avail_o   (cap_avail),
      .ahb_hbusreq_o (ahb_hbusreq),
      .ahb_hlock_o   (ahb_hlock),
      .ahb_hgrant_i  (ahb_hgrant),
      .ahb_htrans_o  (ahb_htrans),
      .ahb_hburst_o  (ahb_hburst),
      .ahb_hsize_o   (ahb_hsize),
      .ahb_haddr_o   (ahb_haddr),
      .ahb_hwrite_o  (ahb_hwrite),
      .ahb_hwdata_o  (ahb_hwdata),
      .ahb_hprot_o   (ahb_hprot),
      .ahb_hready_i  (ahb_hready),
      .ahb_hresp_i   (ahb_hresp),
      .apb_psel_i    (apb_psel),
      .apb_penable_i (apb_penable),
      .apb_pwrite_i  (apb_pwrite),
      .apb_paddr_i   (apb_paddr),
      .apb_pwdata_i  (apb_pwdata),
      .apb_prdata_o  (apb_prdata),
      .apb_pready_o  (apb_pready),
      .apb_pslverr_o (apb_pslverr),
      .irq_o         (irq),
      .hk_alarm_o    (hk_alarm),
      .hk_irq_o      (hk_irq),
      .sync_i        (sync_pin),
      .tsync_irq_o   (tsync_irq),
      .tsync_desync_o(tsync_desync),
      .bist_irq_o    (bist_irq)
  );

  // The core hooks of the design as the model takes them (sequencer
  // specification, section 17), in the cycle before each edge. The
  // cross-transport ABORT part of the external stop request is predicted by
  // the bench's arbiter reference; the rest is read from the system top's
  // hook wiring, where a companion block drives it (tied off until then). A
  // scenario group checks those drives against its own reference.
  logic        hook_stop;
  logic        hook_tload;
  logic [31:0] hook_tload_coarse;
  logic [15:0] hook_tload_fine;
  logic        hook_mem_test;
  // The hook scenarios force the core's external stop input itself (not the
  // HK monitor's output, whose own checker would see a stop with no record)
  // and tell the model through hook_stop_forced.
  logic        hook_stop_forced;
  initial hook_stop_forced = 1'b0;
  assign hook_stop = u_dut.hk_stop || hook_stop_forced;
  assign hook_tload = u_dut.tload_bus.load;
  assign hook_tload_coarse = u_dut.tload_bus.load_coarse;
  assign hook_tload_fine = u_dut.tload_bus.load_fine;
  assign hook_mem_test = u_dut.mtest_prog_bus.test_mode || u_dut.mtest_cap_bus.test_mode;

  // ------------------------------------------------------ verdict
  string       scenario = "";
  int unsigned mismatches = 0;
  int unsigned cycle;

  // A failed check: reported (the first few), counted; the scenario fails.
  function automatic void fail(input string what);
    mismatches++;
    if (mismatches > MAX_REPORTS) return;
    // The comparison reports carry their cycle already.
    if (what.len() > 6 && what.substr(0, 5) == "cycle ")
      $display("FAIL tb_sys:%s: %s", scenario, what);
    else $display("FAIL tb_sys:%s: cycle %0d %s", scenario, cycle, what);
  endfunction

  // A model mismatch: every later cycle would differ too, so the run stops.
  function automatic void fail_stop(input string what);
    fail(what);
    $fatal(1, "tb_sys:%s: model mismatch", scenario);
  endfunction

  // ------------------------------------------------ JTAG adapter, reference
  logic [7:0] jtag_tx_seen;
  logic       j_tdo;
  logic       j_tdo_oe;
  logic       j_start;
  logic       j_load;
  logic       j_rx;
  logic [7:0] j_rx_byte;
  logic       j_end;
  logic       j_error;
  logic [3:0] j_state;
  logic [3:0] j_instr;
  logic       j_in_frame;
  logic [2:0] j_bit_count;
  logic       j_rise;
  logic       j_fall;
  logic       j_test_reset;

  tb_jtag_driver #(
      .CLK_PS(CLK_PS),
      .FIRST_EDGE_PS(CLK_HALF_PS)
  ) u_drv (
      .clk   (clk),
      .tdo   (tdo),
      .tck   (tck),
      .tms   (tms),
      .tdi   (tdi),
      .trst_n(trst_n)
  );

  tb_jtag_ref #(
      .IDCODE_P(IDCODE_DEFAULT)
  ) u_jref (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .tx_byte        (jtag_tx_seen),
      // The BIST's result vector is the TAP's input: the MBIST data register
      // captures it (JTAG page, section 11); the BIST's own reference checks
      // the vector.
      .bist_result    (u_dut.bist_result),
      .exp_bist_start (),
      .exp_tdo        (j_tdo),
      .exp_tdo_oe     (j_tdo_oe),
      .exp_frame_start(j_start),
      .exp_tx_load    (j_load),
      .exp_rx_valid   (j_rx),
      .exp_rx_byte    (j_rx_byte),
      .exp_frame_end  (j_end),
      .exp_frame_error(j_error),
      .state          (j_state),
      .instruction    (j_instr),
      .in_frame       (j_in_frame),
      .bit_count      (j_bit_count),
      .rise           (j_rise),
      .fall           (j_fall),
      .test_reset     (j_test_reset)
  );

  // -------------- SPI reference (sequencer specification, section 12)
  // Two-flop synchronizers with the reset values SCK 0, CS_n 1, MOSI 0.
  logic [7:0] spi_tx_seen;
  logic       s_sck_meta;
  logic       s_sck_sync;
  logic       s_sck_prev;
  logic       s_cs_meta;
  logic       s_cs_sync;
  logic       s_cs_prev;
  logic       s_mosi_meta;
  logic       s_mosi_sync;
  logic [2:0] s_bit_count;
  logic [7:0] s_rx_shift;
  logic       s_rx_q;
  logic [7:0] s_rx_byte_q;
  logic       s_start;
  logic       s_load;
  logic       s_end;
  logic       s_error;
  logic       s_bit;

  always_comb begin
    s_start = !s_cs_sync && s_cs_prev;
    // A rise in the cycle of the CS_n fall breaks CS setup; never driven.
    s_bit   = s_sck_sync && !s_sck_prev && !s_cs_sync && !s_start;
    s_load  = s_start || (s_bit && s_bit_count == 3'd7);
    s_end   = s_cs_sync && !s_cs_prev && s_bit_count == 3'd0;
    s_error = s_cs_sync && !s_cs_prev && s_bit_count != 3'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_sck_meta <= 1'b0;
      s_sck_sync <= 1'b0;
      s_sck_prev <= 1'b0;
      s_cs_meta <= 1'b1;
      s_cs_sync <= 1'b1;
      s_cs_prev <= 1'b1;
      s_mosi_meta <= 1'b0;
      s_mosi_sync <= 1'b0;
      s_bit_count <= 3'd0;
      s_rx_q <= 1'b0;
    end else begin
      s_sck_meta <= u_spi.sck;
      s_sck_sync <= s_sck_meta;
      s_sck_prev <= s_sck_sync;
      s_cs_meta <= u_spi.cs_n;
      s_cs_sync <= s_cs_meta;
      s_cs_prev <= s_cs_sync;
      s_mosi_meta <= u_spi.mosi;
      s_mosi_sync <= s_mosi_meta;
      s_rx_q <= s_bit && s_bit_count == 3'd7;
      if (s_bit && s_bit_count == 3'd7) s_rx_byte_q <= {s_rx_shift[6:0], s_mosi_sync};
      if (s_start) begin
        s_bit_count <= 3'd0;
      end else if (s_bit) begin
        s_bit_count <= s_bit_count + 3'd1;
        s_rx_shift  <= {s_rx_shift[6:0], s_mosi_sync};
      end
    end
  end

  // ---------- arbiter reference (JTAG front end specification, section 9;
  // cross-transport ABORT, system page, section 3)
  logic        [ 1:0] owner_q;
  logic               spi_refused_q;
  logic               jtag_refused_q;
  logic               spi_grant;
  logic               jtag_grant;
  logic               spi_refuse;
  logic               jtag_refuse;
  // Complete bytes of the refused frame of each front end.
  int unsigned        spi_refused_bytes;
  int unsigned        jtag_refused_bytes;
  logic               spi_refused_rx;
  logic               jtag_refused_rx;
  // The arbiter's abort_o of this cycle: a refused frame's first complete
  // byte is ABORT.
  logic               xabort;
  int unsigned        xaborts;
  // Command-port events of this cycle, for the model step of the next edge.
  logic               c_start;
  logic               c_load;
  logic               c_rx;
  logic        [ 7:0] c_rx_byte;
  logic               c_end;
  logic               c_error;
  logic               c_refused;
  logic               c_spi_ends;
  logic               c_jtag_ends;

  // ------------------------------------------------- model and checks
  int                 model_pins;
  int                 model_tx;
  int                 exp_push;
  int                 exp_tag;
  int                 exp_payload;
  int                 exp_pair;
  logic               model_valid;
  // Pins compared with the model: never MISO and MISO_OE (the model's
  // command-port entry has no SPI pins); drain scenarios also leave out
  // CAP_AVAIL, as the model has no drain engine.
  pins_t              compare_mask;
  // Check MISO bytes against the bytes the model offered (off while a drain
  // engine may own the FIFO).
  bit                 check_miso;
  // The time-load port's host_load sampled in the cycle before the last edge.
  logic               host_load_seen;
  // Every record the sequencer pushed, in order: {tag, payload}.
  logic        [35:0] model_records      [$];

  // Records and counts for the scenario checks.
  logic        [ 7:0] jtag_taken         [$];
  logic        [ 7:0] spi_taken          [$];
  logic        [ 7:0] status_seen;
  logic        [ 1:0] status_seen_owner;
  logic        [ 1:0] jtag_start_owner;
  int unsigned        jtag_load_cycles   [$];
  int unsigned        ties;
  int unsigned        end_and_start;
  int unsigned        spi_refusals;
  int unsigned        jtag_refusals;
  int unsigned        regrants;
  logic               run_forbidden;
  int unsigned        run_starts;
  logic               running_before;

  always @(posedge clk) begin
    int tag, payload, pair;
    // The model acts on the events and hooks of the cycle before this edge.
    elver_model_set_hooks(int'(xabort || hook_stop), int'(hook_tload), int'(hook_tload_coarse),
                          int'(hook_tload_fine), int'(hook_mem_test));
    model_pins = elver_model_step_cmd(
      int'(rst_n),
      int'(c_start),
      int'(c_load),
      int'(c_rx),
      int'(c_rx_byte),
      int'(c_end),
      int'(c_error),
      int'(c_refused),
      int'(trig),
      int'(adc_data)
    );
    model_tx = elver_model_tx_byte();
    exp_push = elver_model_push(tag, payload, pair);
    exp_tag = tag;
    exp_payload = payload;
    exp_pair = pair;
    if (exp_push != 0) model_records.push_back({4'(tag), 32'(payload)});
    if (rst_n && model_valid && host_load_seen !== (elver_model_host_load() != 0))
      fail_stop($sformatf("tload.host_load %b, model %0d", host_load_seen, elver_model_host_load()
                ));
    if (!rst_n) model_valid = 1'b1;
    cycle = cycle + 1;
    if (!rst_n) begin
      owner_q = OWNER_NONE;
      spi_refused_q = 1'b0;
      jtag_refused_q = 1'b0;
      spi_refused_bytes = 0;
      jtag_refused_bytes = 0;
    end else begin
      if (spi_grant) owner_q = OWNER_SPI;
      else if (jtag_grant) owner_q = OWNER_JTAG;
      else if ((owner_q == OWNER_SPI && c_spi_ends) || (owner_q == OWNER_JTAG && c_jtag_ends))
        owner_q = OWNER_NONE;
      if (spi_refuse) spi_refused_bytes = 0;
      else if (spi_refused_rx) spi_refused_bytes++;
      if (jtag_refuse) jtag_refused_bytes = 0;
      else if (jtag_refused_rx) jtag_refused_bytes++;
      if (spi_refuse) spi_refused_q = 1'b1;
      else if (c_spi_ends) spi_refused_q = 1'b0;
      if (jtag_refuse) jtag_refused_q = 1'b1;
      else if (c_jtag_ends) jtag_refused_q = 1'b0;
    end
  end

  function automatic pins_t dut_pins();
    return pack_pins(
        adc_oeb_ch_n,
        adc_oeb_hk_n,
        adc_hk_sel,
        adc_smpclk,
        dac_sdo,
        dac_sck,
        dac_sync_n,
        dac_cal_en,
        u_spi.miso,
        spi_miso_oe,
        running,
        error_pin,
        fail_pin,
        cap_avail
    );
  endfunction

  always @(negedge clk) begin
    string mismatch;
    // Arbitration of this cycle's front-end events.
    spi_grant = owner_q == OWNER_NONE && s_start;
    jtag_grant = owner_q == OWNER_NONE && j_start && !s_start;
    spi_refuse = s_start && !spi_grant;
    jtag_refuse = j_start && !jtag_grant;
    c_spi_ends = s_end || s_error;
    c_jtag_ends = j_end || j_error;
    c_start = spi_grant || jtag_grant;
    c_load = 1'b0;
    c_rx = 1'b0;
    c_rx_byte = 8'd0;
    c_end = 1'b0;
    c_error = 1'b0;
    if (owner_q == OWNER_SPI || spi_grant) begin
      c_load = s_load;
      c_rx = s_rx_q;
      c_rx_byte = s_rx_byte_q;
      c_end = s_end;
      c_error = s_error;
    end else if (owner_q == OWNER_JTAG || jtag_grant) begin
      c_load = j_load;
      c_rx = j_rx;
      c_rx_byte = j_rx_byte;
      c_end = j_end;
      c_error = j_error;
    end
    c_refused = spi_refuse || jtag_refuse;
    spi_refused_rx = spi_refused_q && s_rx_q;
    jtag_refused_rx = jtag_refused_q && j_rx;
    xabort = (spi_refused_rx && spi_refused_bytes == 0 && s_rx_byte_q == CMD_ABORT)
        || (jtag_refused_rx && jtag_refused_bytes == 0 && j_rx_byte == CMD_ABORT);
    if (xabort) xaborts++;
    spi_tx_seen = (spi_refused_q || spi_refuse || owner_q == OWNER_JTAG || jtag_grant) ?
        REFUSAL : 8'(model_tx);
    jtag_tx_seen = (jtag_refused_q || jtag_refuse || owner_q == OWNER_SPI || spi_grant) ?
        REFUSAL : 8'(model_tx);
    if (model_valid) begin
      mismatch = compare_pins(cycle, dut_pins(), pins_t'(model_pins), compare_mask);
      if (mismatch != "") fail_stop(mismatch);
      mismatch = compare_push(
        cycle,
        u_dut.u_core.push_bus.push,
        u_dut.u_core.push_bus.tag,
        u_dut.u_core.push_bus.payload,
        u_dut.u_core.push_bus.pair_first,
        u_dut.u_core.push_bus.pair_second,
        exp_push,
        exp_tag,
        exp_payload,
        exp_pair
      );
      if (mismatch != "") fail_stop(mismatch);
      // The push observation hook carries every push as the core makes it.
      mismatch = compare_push(
        cycle,
        u_dut.push_obs_bus.push,
        u_dut.push_obs_bus.tag,
        u_dut.push_obs_bus.payload,
        u_dut.push_obs_bus.pair_first,
        u_dut.push_obs_bus.pair_second,
        exp_push,
        exp_tag,
        exp_payload,
        exp_pair
      );
      if (mismatch != "") fail_stop({"push_obs: ", mismatch});
      // The time base's registers on the time-load port.
      if (u_dut.tload_bus.coarse !== 32'(elver_model_coarse())
          || u_dut.tload_bus.fine !== 16'(elver_model_fine())
          || u_dut.tload_bus.presc !== 10'(elver_model_presc()))
        fail_stop($sformatf(
                  "time %h.%h presc %0d, model %h.%h presc %0d",
                  u_dut.tload_bus.coarse,
                  u_dut.tload_bus.fine,
                  u_dut.tload_bus.presc,
                  elver_model_coarse(),
                  elver_model_fine(),
                  elver_model_presc()
                  ));
      if (tdo !== j_tdo) fail_stop($sformatf("tdo %b, expected %b", tdo, j_tdo));
      if (tdo_oe !== j_tdo_oe) fail_stop($sformatf("tdo_oe %b, expected %b", tdo_oe, j_tdo_oe));
      if (run_forbidden && running) fail_stop("a refused frame's RUN started the sequencer");
    end
    host_load_seen = u_dut.tload_bus.host_load;
    if (j_start) begin
      jtag_taken.delete();
      jtag_load_cycles.delete();
      jtag_start_owner = owner_q;
    end
    if (j_load) begin
      jtag_taken.push_back(jtag_tx_seen);
      jtag_load_cycles.push_back(cycle);
    end
    if (s_start) spi_taken.delete();
    if (s_load) spi_taken.push_back(spi_tx_seen);
    if (j_rise && j_state == 4'h6 && j_instr == 4'h3) begin
      status_seen = jtag_tx_seen;
      status_seen_owner = owner_q;
    end
    if (owner_q == OWNER_NONE && s_start && j_start) ties++;
    if (owner_q == OWNER_SPI && c_spi_ends && j_start) end_and_start++;
    if (spi_refuse) spi_refusals++;
    if (running && !running_before) run_starts++;
    running_before = running;
    if (jtag_refuse) jtag_refusals++;
    if (spi_grant && jtag_refused_q) regrants++;
    // New stimulus for the next edge: a behavioral bus that changes every
    // cycle, so that a capture one edge off shows.
    adc_data = 14'($urandom);
  end

  // ------------------------------------------------------ common helpers
  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_not_running();
    bit stopped;
    spi.wait_not_running(200000, stopped);
    if (!stopped) fail("program did not stop");
  endtask

  // An SPI frame of whole bytes; with check_miso, every MISO byte must be
  // the byte the host controller (or the refusal) offered at its tx_load.
  task automatic spi_frame(input logic [7:0] tx[$], input int unsigned fall_at,
                           input int unsigned rise_at, output logic [7:0] rx[$]);
    byte unsigned tx_b[$];
    byte unsigned rx_b[$];
    foreach (tx[i]) tx_b.push_back(tx[i]);
    spi.frame(tx_b, rx_b, fall_at, rise_at);
    rx.delete();
    foreach (rx_b[i]) rx.push_back(rx_b[i]);
    if (check_miso) begin
      foreach (rx[n])
      if (rx[n] !== spi_taken[n])
        fail($sformatf("MISO byte %0d is %h, the byte taken was %h", n, rx[n], spi_taken[n]));
    end
  endtask

  // Reset and model start of every scenario.
  task automatic bench_start();
    cycle = 0;
    model_valid = 1'b0;
    owner_q = OWNER_NONE;
    spi_refused_q = 1'b0;
    jtag_refused_q = 1'b0;
    spi_refused_bytes = 0;
    jtag_refused_bytes = 0;
    xabort = 1'b0;
    xaborts = 0;
    c_start = 1'b0;
    c_load = 1'b0;
    c_rx = 1'b0;
    c_rx_byte = 8'd0;
    c_end = 1'b0;
    c_error = 1'b0;
    c_refused = 1'b0;
    spi_tx_seen = 8'd0;
    jtag_tx_seen = 8'd0;
    ties = 0;
    end_and_start = 0;
    spi_refusals = 0;
    jtag_refusals = 0;
    regrants = 0;
    run_starts = 0;
    running_before = 1'b0;
    run_forbidden = 1'b0;
    compare_mask = ~MASK_SPI;
    check_miso = 1'b1;
    host_load_seen = 1'b0;
    rst_n = 1'b0;
    trig = 1'b0;
    adc_data = 14'd0;
    ahb_hgrant = 1'b0;
    ahb_hready = 1'b1;
    ahb_hresp = 2'b00;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    elver_model_init(16, 16, 2, 750);
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);
  endtask

  `include "tb_sys_jtag_host.svh"
  `include "tb_sys_apb.svh"
  `include "tb_sys_scenarios.svh"

  initial begin
    bit found;
    done = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) begin
      $display("FAIL tb_sys: give +scenario=NAME (+scenario=list names them)");
      $fatal(1, "no scenario");
    end
    if (scenario == "list") begin
      run_scenario("", 1'b1, found);
      $finish;
    end
    void'($urandom(scenario_seed(scenario)));
    bench_start();
    run_scenario(scenario, 1'b0, found);
    if (!found) begin
      $display("FAIL tb_sys:%s: no such scenario", scenario);
      $fatal(1, "unknown scenario");
    end
    if (mismatches != 0) begin
      $display("FAIL tb_sys:%s: %0d failed checks", scenario, mismatches);
      $fatal(1, "scenario failed");
    end
    $display("PASS tb_sys:%s", scenario);
    done = 1'b1;
  end

  // A fixed seed per scenario, from its name.
  function automatic int unsigned scenario_seed(input string name);
    int unsigned seed;
    seed = 32'h5eed_0000;
    for (int i = 0; i < name.len(); i++) seed = seed * 31 + name.getc(i);
    return seed;
  endfunction

endmodule
