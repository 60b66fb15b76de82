// System-top bench of the JTAG front end: every host command over JTAG, and
// SPI and JTAG frames colliding, on elver_sys_top. The JTAG reference (and an
// SPI and arbiter reference, all from the specification pages) predict the
// command-port events; the C model, fed those events, predicts the
// sequencer pins every cycle and the bytes sent, which TDO must carry.
module tb_sys_jtag;
  localparam longint CLK_HALF_PS = 10173;
  localparam longint CLK_PS = 2 * CLK_HALF_PS;
  localparam int unsigned WATCHDOG_CYCLES = 8000000;
  localparam int unsigned SEED = 4553;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1455_3001;
  localparam logic [7:0] REFUSAL = 8'hFF;
  // Figures of the JTAG page, section "Figures", and the target of the
  // elver-seq specification, section "Latency budgets".
  localparam int unsigned RUN_EDGES = 4;
  localparam int unsigned RUN_SEL_CH_EDGES = 5;
  localparam int unsigned ABORT_EDGES = 4;
  localparam int unsigned RUN_TARGET_EDGES = 6;
  localparam int unsigned RANDOM_FRAMES = 2000;
  // Instructions and TAP states of the JTAG page.
  localparam logic [3:0] INSTR_IDCODE = 4'h1;
  localparam logic [3:0] INSTR_CMD = 4'h2;
  localparam logic [3:0] INSTR_STATUS = 4'h3;
  localparam logic [3:0] ST_CAPTURE_DR = 4'h6;
  // Host commands, elver-seq specification section "Host command port".
  localparam logic [7:0] CMD_NOP = 8'h00;
  localparam logic [7:0] CMD_READ_ID = 8'h01;
  localparam logic [7:0] CMD_WRITE_WORD = 8'h10;
  localparam logic [7:0] CMD_READ_WORD = 8'h11;
  localparam logic [7:0] CMD_READ_STATUS = 8'h20;
  localparam logic [7:0] CMD_READ_TIME = 8'h21;
  localparam logic [7:0] CMD_RUN = 8'h30;
  localparam logic [7:0] CMD_ABORT = 8'h31;
  localparam logic [7:0] CMD_LOAD_TIME = 8'h40;
  localparam logic [7:0] CMD_STREAM = 8'h50;
  localparam logic [7:0] CMD_CLEAR_FLAGS = 8'h60;
  localparam logic [7:0] CMD_CLEAR_FIFO = 8'h61;
  localparam logic [7:0] CMD_UNKNOWN = 8'h77;
  // Status byte 3 flags and the summary's flag bit.
  localparam int unsigned FLAG_FRAMING = 4;
  localparam int unsigned FLAG_BUSY = 5;
  localparam int unsigned FLAG_BAD_CMD = 6;
  localparam int unsigned FLAG_COLLISION = 7;
  // Program words, elver-seq specification section "Instruction set".
  localparam logic [23:0] W_HALT = 24'h900000;
  localparam logic [23:0] W_TSTAMP = 24'h900001;
  localparam logic [23:0] W_CAL_OFF = 24'h900002;
  localparam logic [23:0] W_CAL_ON = 24'h900003;
  localparam logic [23:0] W_SAMPLE = 24'h500000;
  localparam logic [23:0] W_ENDLOOP = 24'hA00000;
  // Packed pin positions of the model (tests/model/elver_model.h).
  localparam int PIN_MISO = 16;
  localparam int PIN_MISO_OE = 17;
  localparam int PIN_COUNT = 22;
  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_SPI = 2'd1;
  localparam logic [1:0] OWNER_JTAG = 2'd2;

  import "DPI-C" function void elver_model_init(
    input int conv_cycles,
    input int dac_frame_len,
    input int dac_div,
    input int fine_div
  );
  import "DPI-C" function int elver_model_step_cmd(
    input int rst_n,
    input int frame_start,
    input int tx_load,
    input int rx_valid,
    input int rx_byte,
    input int frame_end,
    input int frame_error,
    input int refused,
    input int trig,
    input int adc_data
  );
  import "DPI-C" function int elver_model_tx_byte();
  import "DPI-C" function int elver_model_state();
  import "DPI-C" function int elver_model_flags();

  logic clk;
  logic done;

  tb_unit_shell #(
      .NAME("tb_sys_jtag"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  // ------------------------------------------------------------- DUT
  logic        rst_n;
  logic        spi_sck;
  logic        spi_cs_n;
  logic        spi_mosi;
  logic        spi_miso;
  logic        spi_miso_oe;
  logic        tck;
  logic        tms;
  logic        tdi;
  logic        trst_n;
  logic        tdo;
  logic        tdo_oe;
  logic        trig;
  logic [13:0] adc_data;
  logic [ 7:0] adc_oeb_ch_n;
  logic        adc_oeb_hk_n;
  logic [ 1:0] adc_hk_sel;
  logic        adc_smpclk;
  logic        dac_sdo;
  logic        dac_sck;
  logic        dac_sync_n;
  logic        dac_cal_en;
  logic        running;
  logic        error;
  logic        fail_pin;
  logic        cap_avail;
  logic        ahb_hbusreq;
  logic        ahb_hlock;
  logic [ 1:0] ahb_htrans;
  logic [ 2:0] ahb_hburst;
  logic [ 2:0] ahb_hsize;
  logic [31:0] ahb_haddr;
  logic        ahb_hwrite;
  logic [31:0] ahb_hwdata;
  logic [ 3:0] ahb_hprot;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  elver_sys_top u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .spi_sck_i    (spi_sck),
      .spi_cs_ni    (spi_cs_n),
      .spi_mosi_i   (spi_mosi),
      .spi_miso_o   (spi_miso),
      .spi_miso_oe_o(spi_miso_oe),
      .jtag_tck_i   (tck),
      .jtag_tms_i   (tms),
      .jtag_tdi_i   (tdi),
      .jtag_trst_ni (trst_n),
      .jtag_tdo_o   (tdo),
      .jtag_tdo_oe_o(tdo_oe),
      .trig_i       (trig),
      .adc_data_i   (adc_data),
      .adc_oeb_ch_no(adc_oeb_ch_n),
      .adc_oeb_hk_no(adc_oeb_hk_n),
      .adc_hk_sel_o (adc_hk_sel),
      .adc_smpclk_o (adc_smpclk),
      .dac_sdo_o    (dac_sdo),
      .dac_sck_o    (dac_sck),
      .dac_sync_no  (dac_sync_n),
      .dac_cal_en_o (dac_cal_en),
      .running_o    (running),
      .error_o      (error),
      .fail_o       (fail_pin),
      .cap_avail_o  (cap_avail),
      .ahb_hbusreq_o(ahb_hbusreq),
      .ahb_hlock_o  (ahb_hlock),
      .ahb_hgrant_i (1'b0),
      .ahb_htrans_o (ahb_htrans),
      .ahb_hburst_o (ahb_hburst),
      .ahb_hsize_o  (ahb_hsize),
      .ahb_haddr_o  (ahb_haddr),
      .ahb_hwrite_o (ahb_hwrite),
      .ahb_hwdata_o (ahb_hwdata),
      .ahb_hprot_o  (ahb_hprot),
      .ahb_hready_i (1'b1),
      .ahb_hresp_i  (2'b00),
      .apb_psel_i   (1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i (1'b0),
      .apb_paddr_i  ('0),
      .apb_pwdata_i (32'd0),
      .apb_prdata_o (apb_prdata),
      .apb_pready_o (apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .irq_o        (irq)
  );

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

  // -------------- SPI reference (elver-seq specification, section 12)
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
      s_sck_meta <= spi_sck;
      s_sck_sync <= s_sck_meta;
      s_sck_prev <= s_sck_sync;
      s_cs_meta <= spi_cs_n;
      s_cs_sync <= s_cs_meta;
      s_cs_prev <= s_cs_sync;
      s_mosi_meta <= spi_mosi;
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

  // ------------------------------ arbiter reference (JTAG page, section 9)
  logic        [1:0] owner_q;
  logic              spi_refused_q;
  logic              jtag_refused_q;
  logic              spi_grant;
  logic              jtag_grant;
  logic              spi_refuse;
  logic              jtag_refuse;
  // Command-port events of this cycle, for the model step of the next edge.
  logic              c_start;
  logic              c_load;
  logic              c_rx;
  logic        [7:0] c_rx_byte;
  logic              c_end;
  logic              c_error;
  logic              c_refused;
  logic              c_spi_ends;
  logic              c_jtag_ends;

  int                model_pins;
  int                model_tx;
  logic              model_valid;
  int unsigned       cycle;

  // Records and counts for the scenario checks.
  logic        [7:0] jtag_taken        [$];
  logic        [7:0] spi_taken         [$];
  logic        [7:0] status_seen;
  logic        [1:0] status_seen_owner;
  logic        [1:0] jtag_start_owner;
  int unsigned       jtag_load_cycles  [$];
  int unsigned       ties;
  int unsigned       end_and_start;
  int unsigned       spi_refusals;
  int unsigned       jtag_refusals;
  int unsigned       regrants;
  logic              run_forbidden;
  int unsigned       run_starts;
  logic              running_before;

  task automatic fail(input string what);
    $display("FAIL tb_sys_jtag: cycle %0d %s", cycle, what);
    $fatal(1, "tb_sys_jtag mismatch");
  endtask

  always @(posedge clk) begin
    // The model acts on the events of the cycle before this edge.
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
    if (!rst_n) model_valid = 1'b1;
    cycle = cycle + 1;
    if (!rst_n) begin
      owner_q = OWNER_NONE;
      spi_refused_q = 1'b0;
      jtag_refused_q = 1'b0;
    end else begin
      if (spi_grant) owner_q = OWNER_SPI;
      else if (jtag_grant) owner_q = OWNER_JTAG;
      else if ((owner_q == OWNER_SPI && c_spi_ends) || (owner_q == OWNER_JTAG && c_jtag_ends))
        owner_q = OWNER_NONE;
      if (spi_refuse) spi_refused_q = 1'b1;
      else if (c_spi_ends) spi_refused_q = 1'b0;
      if (jtag_refuse) jtag_refused_q = 1'b1;
      else if (c_jtag_ends) jtag_refused_q = 1'b0;
    end
  end

  function automatic logic [PIN_COUNT-1:0] dut_pins();
    logic [PIN_COUNT-1:0] pins;
    pins = '0;
    pins[7:0] = adc_oeb_ch_n;
    pins[8] = adc_oeb_hk_n;
    pins[10:9] = adc_hk_sel;
    pins[11] = adc_smpclk;
    pins[12] = dac_sdo;
    pins[13] = dac_sck;
    pins[14] = dac_sync_n;
    pins[15] = dac_cal_en;
    pins[18] = running;
    pins[19] = error;
    pins[20] = fail_pin;
    pins[21] = cap_avail;
    return pins;
  endfunction

  always @(negedge clk) begin
    logic [PIN_COUNT-1:0] expected;
    logic [PIN_COUNT-1:0] mask;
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
    spi_tx_seen = (spi_refused_q || spi_refuse || owner_q == OWNER_JTAG || jtag_grant) ?
        REFUSAL : 8'(model_tx);
    jtag_tx_seen = (jtag_refused_q || jtag_refuse || owner_q == OWNER_SPI || spi_grant) ?
        REFUSAL : 8'(model_tx);
    if (model_valid) begin
      mask = ~(PIN_COUNT'(1) << PIN_MISO | PIN_COUNT'(1) << PIN_MISO_OE);
      expected = PIN_COUNT'(model_pins) & mask;
      if ((dut_pins() & mask) !== expected)
        fail($sformatf(
             "pins %h, model %h (differ %h)",
             dut_pins() & mask,
             expected,
             (dut_pins() & mask) ^ expected
             ));
      if (tdo !== j_tdo) fail($sformatf("tdo %b, expected %b", tdo, j_tdo));
      if (tdo_oe !== j_tdo_oe) fail($sformatf("tdo_oe %b, expected %b", tdo_oe, j_tdo_oe));
      if (run_forbidden && running) fail("a refused frame's RUN started the sequencer");
    end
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
    if (j_rise && j_state == ST_CAPTURE_DR && j_instr == INSTR_STATUS) begin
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

  // ---------------------------------------------------- JTAG host side
  int capture_index;
  // Pauses per thousand bits in CMD frames.
  int unsigned pause_per_mille = 25;

  function automatic logic [7:0] byte_of(input logic bits[$], input int unsigned first);
    logic [7:0] value;
    value = 8'd0;
    for (int i = 0; i < 8; i++) if (first + i < bits.size()) value[i] = bits[first+i];
    return value;
  endfunction

  task automatic jtag_ir(input logic [3:0] code);
    u_drv.begin_seq();
    u_drv.ir_scan(code);
    u_drv.run_seq();
    if (j_instr != code) fail("IR scan did not load the reference");
  endtask

  // One CMD frame of whole bytes (extra_bits more TDI bits, for a mid-byte
  // end); the TDO bytes at the adapter must be the bytes taken at the
  // tx_loads. align_at: the Capture-DR rise in that core cycle (0: free).
  task automatic jtag_frame_ex(input logic [7:0] tx[$], input int unsigned extra_bits,
                               input int unsigned align_at, input int trst_in_bit,
                               output logic [7:0] rx[$]);
    logic bits[$];
    logic pauses[$];
    logic out[$];
    bits.delete();
    pauses.delete();
    foreach (tx[n]) for (int i = 0; i < 8; i++) bits.push_back(tx[n][i]);
    repeat (extra_bits) bits.push_back(1'($urandom));
    // A pause now and then, mid-byte or at a byte boundary: it must change
    // nothing at the command port.
    foreach (bits[i]) pauses.push_back($urandom_range(999) < pause_per_mille);
    u_drv.begin_seq();
    u_drv.dr_scan(bits, pauses, 1'b0, capture_index);
    if (align_at != 0) begin
      u_drv.align_index = capture_index;
      u_drv.align_cycle = align_at;
      u_drv.align_offset_ps = CLK_PS / 4 + longint'($urandom_range(32'(CLK_PS / 2)));
    end
    if (trst_in_bit >= 0) begin
      u_drv.trst_before = u_drv.shift_index[trst_in_bit];
      u_drv.trst_toggle = 1'($urandom);
      u_drv.walk = 4'hF;
    end
    u_drv.run_seq();
    if (align_at != 0 && u_drv.align_missed) fail("JTAG rise could not be aligned");
    u_drv.align_missed = 1'b0;
    rx.delete();
    if (trst_in_bit >= 0) return;
    u_drv.shifted_out(out);
    for (int n = 0; n < tx.size(); n++) begin
      rx.push_back(byte_of(out, 8 * n));
      if (rx[n] !== jtag_taken[n])
        fail($sformatf("TDO byte %0d is %h, the byte taken was %h", n, rx[n], jtag_taken[n]));
    end
  endtask

  task automatic jtag_frame(input logic [7:0] tx[$], output logic [7:0] rx[$]);
    jtag_frame_ex(tx, 0, 0, -1, rx);
  endtask

  // ----------------------------------------------------- SPI host side
  // Mode 0, MSB first, inside the specification's host timing; fall_at and
  // rise_at put the CS_n edges in given core cycles (0: free).
  task automatic spi_frame(input logic [7:0] tx[$], input int unsigned fall_at,
                           input int unsigned rise_at, output logic [7:0] rx[$]);
    logic [7:0] value;
    if (fall_at != 0) begin
      if (u_drv.cycle >= fall_at) fail("SPI CS_n fall could not be aligned");
      wait (u_drv.cycle >= fall_at);
      #(CLK_PS / 4 + longint'($urandom_range(32'(CLK_PS / 2))));
    end else begin
      u_drv.wait_clear(longint'($urandom_range(32'(2 * CLK_PS))));
    end
    spi_cs_n = 1'b0;
    u_drv.wait_clear(4 * CLK_PS + longint'($urandom_range(32'(2 * CLK_PS))));
    rx.delete();
    foreach (tx[n]) begin
      for (int i = 7; i >= 0; i--) begin
        spi_mosi = tx[n][i];
        u_drv.wait_clear(CLK_PS + longint'($urandom_range(32'(CLK_PS))));
        value[i] = spi_miso;
        spi_sck  = 1'b1;
        u_drv.wait_clear(2 * CLK_PS + longint'($urandom_range(32'(CLK_PS))));
        spi_sck = 1'b0;
        u_drv.wait_clear(CLK_PS + longint'($urandom_range(32'(CLK_PS))));
      end
      rx.push_back(value);
    end
    if (rise_at != 0) begin
      if (u_drv.cycle >= rise_at) fail("SPI CS_n rise could not be aligned");
      wait (u_drv.cycle >= rise_at);
      #(CLK_PS / 4 + longint'($urandom_range(32'(CLK_PS / 2))));
    end
    spi_cs_n = 1'b1;
    spi_mosi = 1'b0;
    u_drv.wait_clear(4 * CLK_PS + longint'($urandom_range(32'(2 * CLK_PS))));
    foreach (rx[n])
      if (rx[n] !== spi_taken[n])
        fail($sformatf("MISO byte %0d is %h, the byte taken was %h", n, rx[n], spi_taken[n]));
  endtask

  // ------------------------------------------------- host commands
  logic [7:0] tx_bytes[$];
  logic [7:0] rx_bytes[$];

  task automatic frame_of(input logic [7:0] command, input int unsigned length);
    tx_bytes.delete();
    tx_bytes.push_back(command);
    repeat (length - 1) tx_bytes.push_back(8'($urandom));
  endtask

  task automatic write_word(input logic [5:0] address, input logic [23:0] word);
    tx_bytes = '{CMD_WRITE_WORD, 8'(address), word[23:16], word[15:8], word[7:0]};
    jtag_frame(tx_bytes, rx_bytes);
  endtask

  task automatic check_word(input logic [5:0] address, input logic [23:0] word);
    tx_bytes = '{CMD_READ_WORD, 8'(address), 8'h00, 8'h00, 8'h00, 8'h00};
    jtag_frame(tx_bytes, rx_bytes);
    if ({rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== word)
      fail($sformatf(
           "READ_WORD %0d: %h%h%h, written %h", address, rx_bytes[3], rx_bytes[4], rx_bytes[5], word
           ));
  endtask

  task automatic load_program(input logic [23:0] words[$]);
    foreach (words[i]) write_word(6'(i), words[i]);
    foreach (words[i]) check_word(6'(i), words[i]);
  endtask

  // READ_STATUS over JTAG; status bytes 0..9 in status[0..9].
  logic [7:0] status  [10];
  logic [7:0] summary;
  task automatic read_status();
    frame_of(CMD_READ_STATUS, 12);
    jtag_frame(tx_bytes, rx_bytes);
    summary = rx_bytes[1];
    for (int i = 0; i < 10; i++) status[i] = rx_bytes[2+i];
  endtask

  task automatic command(input logic [7:0] code);
    frame_of(code, 1);
    jtag_frame(tx_bytes, rx_bytes);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_not_running();
    int unsigned guard;
    guard = 0;
    while (running) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) fail("program did not stop");
    end
  endtask

  // RUN over JTAG; returns the core edges from the TCK rise of bit 7 of the
  // RUN byte to the first change of the watched pin.
  task automatic run_and_measure(input int pin_index, output int unsigned edges);
    logic [PIN_COUNT-1:0] pins_before;
    int unsigned bit7_cycle;
    pins_before = dut_pins();
    fork
      command(CMD_RUN);
      begin
        while (dut_pins() [pin_index] === pins_before[pin_index]) @(negedge clk);
        edges = cycle;
      end
    join
    bit7_cycle = u_drv.seq_rise_cycle[u_drv.shift_index[7]];
    edges = edges - bit7_cycle;
  endtask

  // ----------------------------------------------------------- main
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    cycle = 0;
    model_valid = 1'b0;
    owner_q = OWNER_NONE;
    spi_refused_q = 1'b0;
    jtag_refused_q = 1'b0;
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
    rst_n = 1'b0;
    spi_sck = 1'b0;
    spi_cs_n = 1'b1;
    spi_mosi = 1'b0;
    trig = 1'b0;
    adc_data = 14'd0;
    elver_model_init(16, 16, 2, 750);
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(4);

    // IDCODE is the instruction after reset.
    begin
      logic bits[$];
      logic out[$];
      logic no_pause[$];
      repeat (32) bits.push_back(1'b0);
      u_drv.begin_seq();
      u_drv.walk = 4'hF;
      u_drv.dr_scan(bits, no_pause, 1'b0, capture_index);
      u_drv.run_seq();
      u_drv.shifted_out(out);
      for (int i = 0; i < 32; i++) idcode_seen[i] = out[i];
      if (idcode_seen !== IDCODE_DEFAULT) fail($sformatf("IDCODE %h", idcode_seen));
    end
    jtag_ir(INSTR_CMD);

    // READ_ID and a program: SEL, SAMPLEs, TSTAMP, CAL, DACW, HALT.
    frame_of(CMD_READ_ID, 6);
    jtag_frame(tx_bytes, rx_bytes);
    if ({rx_bytes[2], rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== 32'h4553_0100)
      fail("READ_ID bytes");
    program_words = '{
        24'h100003,
        24'h400003,
        W_SAMPLE,
        W_SAMPLE,
        24'h400009,
        W_SAMPLE,
        W_TSTAMP,
        W_CAL_ON,
        24'h601234,
        W_CAL_OFF,
        W_HALT
    };
    load_program(program_words);
    read_status();
    if (status[0] !== 8'd0) fail("state not IDLE before RUN");

    // RUN: first pin action running_o (instruction 0 is a WAIT).
    run_and_measure(18, edges);
    $display("MEASURE jtag_run edges=%0d", edges);
    if (edges != RUN_EDGES || edges > RUN_TARGET_EDGES)
      fail($sformatf("RUN over JTAG: %0d edges, the JTAG page gives %0d", edges, RUN_EDGES));
    wait_not_running();
    read_status();
    if (status[0] !== 8'd2) fail("state not DONE after HALT");

    // Streaming with a rewind: five records (three samples and a TSTAMP
    // pair). A frame ending inside record 2 rewinds it; a frame ending
    // mid-byte is a framing error and rewinds too; then a full drain.
    frame_of(CMD_STREAM, 2 + 5 + 3);
    jtag_frame(tx_bytes, rx_bytes);
    if (rx_bytes[2][3] !== 1'b1) fail("streamed record without VALID");
    frame_of(CMD_STREAM, 2 + 5 + 1);
    jtag_frame_ex(tx_bytes, 5, 0, -1, rx_bytes);
    frame_of(CMD_STREAM, 2 + 5 * 5);
    jtag_frame(tx_bytes, rx_bytes);
    for (int i = 0; i < 5; i++)
    if (rx_bytes[2+5*3+i] !== 8'h00) fail("record after the last one is not all zero");
    read_status();
    if (!status[3][FLAG_FRAMING]) fail("mid-byte end of a STREAM frame did not set FRAMING");

    // Time load and read.
    tx_bytes = '{CMD_LOAD_TIME, 8'h12, 8'h34, 8'h56, 8'h78, 8'hFF, 8'hF0};
    jtag_frame(tx_bytes, rx_bytes);
    frame_of(CMD_READ_TIME, 8);
    jtag_frame(tx_bytes, rx_bytes);
    if ({rx_bytes[2], rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== 32'h1234_5678
        || {rx_bytes[6], rx_bytes[7]} < 16'hFFF0)
      fail("READ_TIME after LOAD_TIME");

    // First instruction a SEL to a channel: the OE falls one edge later.
    program_words = '{24'h400001, 24'h10000A, W_HALT};
    load_program(program_words);
    run_and_measure(1, edges);
    $display("MEASURE jtag_run_sel_ch edges=%0d", edges);
    if (edges != RUN_SEL_CH_EDGES || edges > RUN_TARGET_EDGES)
      fail($sformatf(
           "RUN to SEL over JTAG: %0d edges, the JTAG page gives %0d", edges, RUN_SEL_CH_EDGES));
    wait_not_running();

    // BUSY: a program write and a RUN while running; the test reset does not
    // stop the sequencer.
    program_words = '{24'h104E20, W_HALT};
    load_program(program_words);
    command(CMD_CLEAR_FLAGS);
    command(CMD_RUN);
    write_word(6'd1, W_SAMPLE);
    command(CMD_RUN);
    u_drv.trst_before = 0;
    u_drv.trst_toggle = 1'b1;
    u_drv.begin_seq();
    u_drv.walk = 4'hF;
    u_drv.step(1'b1, 1'b0);
    u_drv.run_seq();
    if (!running) fail("the test reset stopped the sequencer");
    jtag_ir(INSTR_CMD);
    read_status();
    if (!status[3][FLAG_BUSY]) fail("write while running did not set BUSY");
    command(CMD_ABORT);
    wait_cycles(4);
    if (running) fail("ABORT did not stop the program");
    check_word(6'd1, W_HALT);

    // ABORT in the middle of a DAC frame: DACW in a loop of 1000.
    program_words = '{24'hC203E8, 24'h60ABCD, W_ENDLOOP, W_HALT};
    load_program(program_words);
    cut_mid_frame = 1'b0;
    for (attempt = 0; attempt < 6 && !cut_mid_frame; attempt++) begin
      command(CMD_RUN);
      wait_cycles(40 + $urandom_range(36));
      fork
        command(CMD_ABORT);
        begin
          logic sync_before;
          while (running) begin
            sync_before = dac_sync_n;
            @(negedge clk);
          end
          edges = cycle;
          cut_mid_frame = !sync_before;
        end
      join
      edges = edges - u_drv.seq_rise_cycle[u_drv.shift_index[7]];
      $display("MEASURE jtag_abort edges=%0d", edges);
      if (edges != ABORT_EDGES)
        fail($sformatf("ABORT over JTAG: %0d edges, the JTAG page gives %0d", edges, ABORT_EDGES));
      if (dac_sync_n !== 1'b1 || dac_sck !== 1'b0 || dac_sdo !== 1'b0)
        fail("DAC pins not safe after ABORT");
      read_status();
      if (status[0] !== 8'd4) fail("state not ABORTED");
    end
    if (!cut_mid_frame) fail("no ABORT landed inside a DAC frame");

    // Flags, FIFO clear, NOP, an unknown command; the STATUS instruction.
    command(CMD_NOP);
    command(CMD_UNKNOWN);
    read_status();
    if (!status[3][FLAG_BAD_CMD]) fail("unknown command did not set BAD_CMD");
    command(CMD_CLEAR_FIFO);
    command(CMD_CLEAR_FLAGS);
    read_status();
    if (status[3] !== 8'h00) fail("CLEAR_FLAGS left a flag");
    jtag_ir(INSTR_STATUS);
    begin
      logic bits[$];
      logic out[$];
      logic no_pause[$];
      repeat (8) bits.push_back(1'($urandom));
      u_drv.begin_seq();
      u_drv.dr_scan(bits, no_pause, 1'b0, capture_index);
      u_drv.run_seq();
      u_drv.shifted_out(out);
      if (byte_of(out, 0) !== status_seen || status_seen !== summary)
        fail("STATUS register is not the status summary");
    end
    jtag_ir(INSTR_CMD);

    // TAP reset in a frame and Exit1-DR mid-byte: WRITE_WORD discarded,
    // FRAMING set.
    write_word(6'd5, 24'h123456);
    tx_bytes = '{CMD_WRITE_WORD, 8'd5, 8'hAA, 8'hBB, 8'hCC};
    jtag_frame_ex(tx_bytes, 0, 0, 8 * 3 + 4, rx_bytes);
    jtag_ir(INSTR_CMD);
    read_status();
    if (!status[3][FLAG_FRAMING]) fail("test reset in a frame did not set FRAMING");
    check_word(6'd5, 24'h123456);
    command(CMD_CLEAR_FLAGS);
    tx_bytes = '{CMD_WRITE_WORD, 8'd5, 8'hAA, 8'hBB};
    jtag_frame_ex(tx_bytes, 3, 0, -1, rx_bytes);
    read_status();
    if (!status[3][FLAG_FRAMING]) fail("Exit1-DR mid-byte did not set FRAMING");
    check_word(6'd5, 24'h123456);
    command(CMD_CLEAR_FLAGS);
    // A frame with no complete byte is ignored: no FRAMING.
    tx_bytes.delete();
    jtag_frame(tx_bytes, rx_bytes);
    read_status();
    if (status[3][FLAG_FRAMING]) fail("a frame with no byte set FRAMING");

    // Streaming rate at the fastest TCK (clk/8): eight records, 40 TCK
    // periods a record.
    program_words = '{24'h400000, 24'hC20008, W_SAMPLE, W_ENDLOOP, W_HALT};
    load_program(program_words);
    command(CMD_RUN);
    wait_cycles(8);
    wait_not_running();
    u_drv.mode = 0;
    pause_per_mille = 0;
    frame_of(CMD_STREAM, 2 + 5 * 6);
    jtag_frame(tx_bytes, rx_bytes);
    pause_per_mille = 25;
    u_drv.mode = 1;
    for (int i = 0; i < 6; i++) if (rx_bytes[2+5*i][3] !== 1'b1) fail("streamed record not VALID");
    edges = (jtag_load_cycles[2+5*5] - jtag_load_cycles[2]) / 5;
    $display("MEASURE jtag_stream cycles_per_record=%0d records_per_s=%0d", edges,
             49152000 / edges);
    if (edges != 320)
      fail($sformatf("streaming: %0d cycles a record, the JTAG page gives 320", edges));
    // CLEAR_FIFO drops the two records left.
    if (!cap_avail) fail("no record left after the rate stream");
    command(CMD_CLEAR_FIFO);
    wait_cycles(2);
    if (cap_avail) fail("CLEAR_FIFO left records");
    read_status();
    if (status[4] !== 8'd0) fail("FIFO level not 0 after CLEAR_FIFO");

    // ---------------------------------------------- collisions
    program_words = '{24'h100010, W_HALT};
    load_program(program_words);
    // JTAG first: the SPI frame (a RUN) is refused, its bytes are 0xFF.
    run_forbidden = 1'b1;
    fork
      begin
        frame_of(CMD_READ_STATUS, 12);
        jtag_frame(tx_bytes, jtag_rx);
      end
      begin
        while (!j_in_frame) @(negedge clk);
        wait_cycles(20 + $urandom_range(60));
        tx_bytes = '{CMD_RUN};
        spi_frame(tx_bytes, 0, 0, spi_rx);
        if (spi_rx[0] !== REFUSAL) fail("refused SPI frame did not read 0xFF");
      end
    join
    run_forbidden = 1'b0;
    if (jtag_rx[1] === REFUSAL) fail("the owning JTAG frame read the refusal pattern");
    read_status();
    if (!status[3][FLAG_COLLISION] || !summary[0]) fail("COLLISION not set (SPI refused)");
    command(CMD_CLEAR_FLAGS);

    // SPI first: the JTAG frame (a RUN) is refused, TDO all ones; STATUS
    // reads 0xFF while SPI owns the port.
    run_forbidden = 1'b1;
    fork
      begin
        frame_of(CMD_READ_STATUS, 40);
        spi_frame(tx_bytes, 0, 0, spi_rx);
      end
      begin
        wait_cycles(10 + $urandom_range(30));
        command(CMD_RUN);
        if (rx_bytes[0] !== REFUSAL) fail("refused JTAG frame did not read 0xFF");
        jtag_ir(INSTR_STATUS);
        begin
          logic bits[$];
          logic out[$];
          logic no_pause[$];
          repeat (8) bits.push_back(1'b0);
          u_drv.begin_seq();
          u_drv.dr_scan(bits, no_pause, 1'b0, capture_index);
          u_drv.run_seq();
          u_drv.shifted_out(out);
          if (status_seen_owner != OWNER_SPI) fail("STATUS capture missed the SPI frame");
          if (byte_of(out, 0) !== REFUSAL)
            fail("STATUS did not read 0xFF while SPI owned the port");
        end
        jtag_ir(INSTR_CMD);
        // A refused frame that ends mid-byte sets no FRAMING.
        tx_bytes = '{CMD_WRITE_WORD};
        jtag_frame_ex(tx_bytes, 3, 0, -1, rx_bytes);
        if (jtag_start_owner != OWNER_SPI) fail("mid-byte JTAG frame missed the SPI frame");
      end
    join
    run_forbidden = 1'b0;
    if (spi_rx[1] === REFUSAL) fail("the owning SPI frame read the refusal pattern");
    tx_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    spi_frame(tx_bytes, 0, 0, spi_rx);
    if (!spi_rx[5][FLAG_COLLISION]) fail("COLLISION not set (JTAG refused), read over SPI");
    if (spi_rx[5][FLAG_FRAMING]) fail("a refused frame's framing error set FRAMING");
    tx_bytes = '{CMD_CLEAR_FLAGS};
    spi_frame(tx_bytes, 0, 0, spi_rx);

    // Both start in the same cycle: SPI wins; its summary byte 0 does not
    // show the collision yet, byte 1 does.
    for (int tie = 0; tie < 4; tie++) begin
      align_at = u_drv.cycle + 400;
      run_forbidden = 1'b1;
      fork
        begin
          tx_bytes = '{CMD_RUN, 8'h00};
          jtag_frame_ex(tx_bytes, 0, align_at, -1, jtag_rx);
        end
        begin
          tx_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
          spi_frame(tx_bytes, align_at, 0, spi_rx);
        end
      join
      run_forbidden = 1'b0;
      if (jtag_rx[0] !== REFUSAL || jtag_rx[1] !== REFUSAL) fail("tie: JTAG not refused");
      if (spi_rx[0][0] !== 1'b0 || spi_rx[1][0] !== 1'b1 || !spi_rx[5][FLAG_COLLISION])
        fail("tie: summary bytes 0 and 1 or status byte 3");
      tx_bytes = '{CMD_CLEAR_FLAGS};
      spi_frame(tx_bytes, 0, 0, spi_rx);
    end
    if (ties != 4) fail($sformatf("%0d of 4 ties reached the command port", ties));

    // SPI's frame ends in the cycle JTAG's starts: refused. Then, while the
    // refused JTAG frame goes on, a new SPI frame is granted (READ_ID).
    align_at = u_drv.cycle + 600;
    run_forbidden = 1'b1;
    fork
      begin
        tx_bytes = '{CMD_RUN, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
        jtag_frame_ex(tx_bytes, 0, align_at, -1, jtag_rx);
      end
      begin
        tx_bytes = '{CMD_NOP, 8'h00};
        spi_frame(tx_bytes, 0, align_at, spi_rx);
        tx_bytes = '{CMD_READ_ID, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
        spi_frame(tx_bytes, 0, 0, spi_rx);
        if ({spi_rx[2], spi_rx[3], spi_rx[4], spi_rx[5]} !== 32'h4553_0100)
          fail("SPI frame granted during a refused JTAG frame: READ_ID bytes");
        if (!j_in_frame) fail("the refused JTAG frame ended before the new SPI frame");
      end
    join
    run_forbidden = 1'b0;
    foreach (jtag_rx[n]) if (jtag_rx[n] !== REFUSAL) fail("end-and-start: JTAG not refused");
    if (end_and_start != 1 || regrants == 0)
      fail($sformatf("end-and-start %0d, regrants %0d", end_and_start, regrants));

    // No deadlock: both transports still work, and a RUN over SPI then an
    // ABORT over JTAG act.
    read_status();
    if (!status[3][FLAG_COLLISION]) fail("COLLISION not set (end and start)");
    tx_bytes = '{CMD_RUN};
    spi_frame(tx_bytes, 0, 0, spi_rx);
    wait_cycles(8);
    if (!running) fail("RUN over SPI after the collisions");
    command(CMD_ABORT);
    wait_cycles(4);
    if (running) fail("ABORT over JTAG after the collisions");
    wait_cycles(50);

    // Random host frames over JTAG, now and then with an SPI frame at a
    // random offset (collisions either way), cut short at a byte boundary
    // or mid-byte, or by TRST_N; every pin, TDO and MISO byte compared.
    program_words = '{
        24'h400002,
        24'hC40014,
        W_SAMPLE,
        24'h600F0F,
        24'h10001E,
        W_ENDLOOP,
        W_TSTAMP,
        W_HALT
    };
    load_program(program_words);
    for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
      logic [7:0] code;
      int unsigned length;
      int unsigned extra;
      int trst_bit;
      u_drv.mode = frame % 11 == 0 ? 2 : frame % 3 == 0 ? 0 : 1;
      case ($urandom_range(
          11
      ))
        0: begin
          code   = CMD_RUN;
          length = 1;
        end
        1: begin
          code   = CMD_ABORT;
          length = 1;
        end
        2: begin
          code   = CMD_WRITE_WORD;
          length = 5;
        end
        3: begin
          code   = CMD_READ_WORD;
          length = 6;
        end
        4: begin
          code   = CMD_READ_STATUS;
          length = 12;
        end
        5: begin
          code   = CMD_READ_TIME;
          length = 8;
        end
        6: begin
          code   = CMD_STREAM;
          length = 2 + 5 * $urandom_range(3);
        end
        7: begin
          code   = CMD_LOAD_TIME;
          length = 7;
        end
        8: begin
          code   = CMD_CLEAR_FLAGS;
          length = 1;
        end
        9: begin
          code   = 8'($urandom_range(1)) ? CMD_CLEAR_FIFO : CMD_NOP;
          length = 2;
        end
        10: begin
          code   = CMD_READ_ID;
          length = 6;
        end
        default: begin
          code   = 8'($urandom);
          length = 3;
        end
      endcase
      frame_of(code, length);
      // Program writes stay clear of the program; some go past the end.
      if (code == CMD_WRITE_WORD) tx_bytes[1] = 8'($urandom_range(8, 70));
      if (code == CMD_READ_WORD) tx_bytes[1] = 8'($urandom_range(70));
      // A third of the frames are cut short.
      if ($urandom_range(2) == 0)
        while (tx_bytes.size() > $urandom_range(length)) void'(tx_bytes.pop_back());
      extra = $urandom_range(4) == 0 ? $urandom_range(7, 1) : 0;
      trst_bit = ($urandom_range(14) == 0 && tx_bytes.size() > 0) ?
          int'($urandom_range(8 * tx_bytes.size() - 1)) : -1;
      if ($urandom_range(3) == 0) begin
        fork
          jtag_frame_ex(tx_bytes, extra, 0, trst_bit, jtag_rx);
          begin
            logic [7:0] spi_bytes[$];
            wait_cycles($urandom_range(400));
            spi_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
            while (spi_bytes.size() > $urandom_range(6, 1)) void'(spi_bytes.pop_back());
            spi_frame(spi_bytes, 0, 0, spi_rx);
          end
        join
      end else begin
        jtag_frame_ex(tx_bytes, extra, 0, trst_bit, jtag_rx);
      end
      if (trst_bit >= 0) jtag_ir(INSTR_CMD);
    end
    u_drv.mode = 1;
    command(CMD_ABORT);
    wait_cycles(20);

    $display(
        "tb_sys_jtag: %0d ties, %0d SPI and %0d JTAG refusals, %0d regrants, %0d runs, %0d TCK rises",
        ties, spi_refusals, jtag_refusals, regrants, run_starts, u_drv.rises);
    done = 1'b1;
  end

endmodule
