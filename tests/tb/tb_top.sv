// elver-seq top-level testbench: the design against the C reference model on
// every clock edge, with an SPI host, behavioral ADC and DAC, a trigger
// driver and an interpreter for the case files of tests/cases.
`timescale 1ps / 1ps

module tb_top
  import elver_pkg::*;
  import tb_bench_pkg::*;
#(
    // Parameters of the design under test, given to elver_top and to the
    // reference model alike (specification, section 4 "Parameters").
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES,
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV,
    parameter int unsigned FINE_DIV_P = FINE_DIV
);

  // 49.152 MHz core clock, rising edges at CLK_LOW + k * CLK_PERIOD.
  localparam time CLK_PERIOD = 20345;
  localparam time CLK_LOW = 10173;
  localparam time CLK_HIGH = CLK_PERIOD - CLK_LOW;
  localparam time FIRST_EDGE = CLK_LOW;
  // Asynchronous inputs never change closer than this to a rising edge, so
  // the values given to the model are exactly those the design samples.
  localparam time EDGE_GUARD = 2000;
  localparam time TRIG_PHASE = 7000;
  localparam int unsigned MAX_BYTES = SPI_MAX_BYTES;
  localparam int unsigned LOG_DEPTH = 16;
  localparam longint unsigned DEFAULT_WATCHDOG = 2_000_000;
  localparam int unsigned MEASURE_TIMEOUT = 2000;
  // Edges a failed case keeps running, stimulus held, before it ends: the
  // bound assertions sample the pins one edge after the edge that moved
  // them, and the ADC checks a capture CONV_CYCLES edges after the
  // sample-clock rise, which may come on the edge after the first mismatch.
  localparam int unsigned POST_FAIL_EDGES = CONV_CYCLES_P + 2;

  // ------------------------------------------------------------ DUT pins
  // SPI host pins and the host (tb_bench_pkg), built at time 0.
  tb_spi_if u_spi (.clk(clk_i));
  assign u_spi.running = running;
  tb_spi_host                spi = new(u_spi, SPI_OFFGRID, CLK_PERIOD, FIRST_EDGE);

  logic                      clk_i = 1'b0;
  logic                      rst_ni = 1'b0;
  logic                      trig = 1'b0;
  logic       [SAMPLE_W-1:0] adc_data;
  logic                      spi_miso_oe;
  logic       [  NUM_CH-1:0] adc_oeb_ch_n;
  logic                      adc_oeb_hk_n;
  logic       [         1:0] adc_hk_sel;
  logic                      adc_smpclk;
  logic                      dac_sdo;
  logic                      dac_sck;
  logic                      dac_sync_n;
  logic                      dac_cal_en;
  logic                      running;
  logic                      error_pin;
  logic                      fail_pin;
  logic                      cap_avail;

  elver_top #(
      .CONV_CYCLES_P  (CONV_CYCLES_P),
      .DAC_FRAME_LEN_P(DAC_FRAME_LEN_P),
      .DAC_DIV_P      (DAC_DIV_P),
      .FINE_DIV_P     (FINE_DIV_P)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (u_spi.sck),
      .spi_cs_ni    (u_spi.cs_n),
      .spi_mosi_i   (u_spi.mosi),
      .spi_miso_o   (u_spi.miso),
      .spi_miso_oe_o(spi_miso_oe),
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
      .error_o      (error_pin),
      .fail_o       (fail_pin),
      .cap_avail_o  (cap_avail)
  );

  // ------------------------------------------------------- bench state
  logic                           bench_clear = 1'b1;
  logic            [NUM_PINS-1:0] exp_pins = '0;
  logic            [NUM_PINS-1:0] prev_exp_pins = '0;
  int                             exp_push = 0;
  int                             exp_tag = 0;
  int                             exp_payload = 0;
  int                             exp_pair = 0;
  bit                             model_live = 1'b0;
  bit                             model_reinit = 1'b1;
  bit                             case_active = 1'b0;
  bit                             case_failed = 1'b0;
  string                          fail_reason = "";
  string                          case_name = "";
  longint unsigned                edge_count = 0;
  longint unsigned                case_edge0 = 0;
  longint unsigned                watchdog_cycles = DEFAULT_WATCHDOG;
  time                            last_edge_time = 0;
  int                             line_no = 0;
  int unsigned                    pushes_seen = 0;

  string                          log_ring                           [LOG_DEPTH];
  int unsigned                    log_count = 0;

  tb_adc #(
      .CONV_CYCLES(CONV_CYCLES_P),
      .NUM_CH     (NUM_CH),
      .SAMPLE_W   (SAMPLE_W)
  ) u_adc (
      .clk_i    (clk_i),
      .clear_i  (bench_clear),
      .stop_i   (!exp_pins[PIN_RUNNING]),
      .oeb_ch_ni(adc_oeb_ch_n),
      .oeb_hk_ni(adc_oeb_hk_n),
      .hk_sel_i (adc_hk_sel),
      .smpclk_i (adc_smpclk),
      .data_o   (adc_data)
  );

  // Deserializer on the design's DAC pins: the frames a real DAC would see.
  tb_dac #(
      .FRAME_LEN(DAC_FRAME_LEN_P)
  ) u_dac (
      .clk_i  (clk_i),
      .clear_i(bench_clear),
      .sdo_i  (dac_sdo),
      .sck_i  (dac_sck),
      .sync_ni(dac_sync_n)
  );

  // Deserializer on the model's predicted DAC pins: the words the design's
  // DAC must receive, compared at the end of each case, and +dac_words.
  tb_dac #(
      .FRAME_LEN(DAC_FRAME_LEN_P)
  ) u_dac_model (
      .clk_i  (clk_i),
      .clear_i(bench_clear),
      .sdo_i  (exp_pins[PIN_DAC_SDO]),
      .sck_i  (exp_pins[PIN_DAC_SCK]),
      .sync_ni(exp_pins[PIN_DAC_SYNC_N])
  );

  // ----------------------------------------------------------- clock
  initial begin
    forever begin
      #(CLK_LOW) clk_i = 1'b1;
      #(CLK_HIGH) clk_i = 1'b0;
    end
  end

  function automatic logic [NUM_PINS-1:0] dut_pins();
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

  function automatic longint unsigned case_cycle();
    return edge_count - case_edge0;
  endfunction

  function automatic void log_event(string text);
    log_ring[log_count%LOG_DEPTH] = $sformatf("cycle %0d: %s", case_cycle(), text);
    log_count++;
  endfunction

  function automatic void dump_log();
    int unsigned first;
    first = (log_count > LOG_DEPTH) ? log_count - LOG_DEPTH : 0;
    $display("  last events:");
    for (int unsigned i = first; i < log_count; i++) $display("    %s", log_ring[i%LOG_DEPTH]);
  endfunction

  function automatic void fail_case(string reason);
    if (!case_active || case_failed) return;
    case_failed = 1'b1;
    fail_reason = reason;
  endfunction

  // ------------------------------------------------- off-grid scheduling
  // Returns the first time at or after t that is at least EDGE_GUARD away
  // from every rising edge of clk_i.
  function automatic time offgrid(time t);
    /* verilator no_inline_task */
    time phase;
    phase = (t + CLK_PERIOD - FIRST_EDGE) % CLK_PERIOD;
    if (phase < EDGE_GUARD) return t + (EDGE_GUARD - phase);
    if (phase > CLK_PERIOD - EDGE_GUARD) return t + (CLK_PERIOD - phase) + EDGE_GUARD;
    return t;
  endfunction

  task automatic wait_until(time t);
    if (t > $time) #(t - $time);
  endtask

  task automatic wait_offgrid();
    wait_until(offgrid($time));
  endtask

  // ------------------------------------------ model step and comparison
  always @(posedge clk_i) begin
    edge_count++;
    last_edge_time = $time;
    if (model_reinit) begin
      elver_model_init(int'(CONV_CYCLES_P), int'(DAC_FRAME_LEN_P), int'(DAC_DIV_P),
                       int'(FINE_DIV_P));
      model_reinit = 1'b0;
      model_live   = 1'b1;
    end
    prev_exp_pins = exp_pins;
    exp_pins = NUM_PINS'(elver_model_step(int'(rst_ni), int'(u_spi.sck), int'(u_spi.cs_n),
                                          int'(u_spi.mosi), int'(trig), int'(adc_data)));
    exp_push = elver_model_push(exp_tag, exp_payload, exp_pair);
  end

  // Outputs and the capture push are compared in the middle of each cycle,
  // when everything the edge started has settled.
  always @(negedge clk_i) begin
    logic [NUM_PINS-1:0] actual;
    logic [NUM_PINS-1:0] changed;
    string mismatch;
    if (model_live && case_active && !case_failed) begin
      actual = dut_pins();
      changed = (exp_pins ^ prev_exp_pins) & ~(22'(1) << PIN_MISO) & ~(22'(1) << PIN_DAC_SCK)
          & ~(22'(1) << PIN_DAC_SDO);
      for (int unsigned i = 0; i < NUM_PINS; i++) begin
        if (changed[i]) log_event($sformatf("%s -> %0d", pin_name(i), exp_pins[i]));
      end
      if (exp_push != 0) begin
        log_event($sformatf("push tag %0d payload 0x%08h pair %0d", exp_tag, exp_payload, exp_pair
                  ));
      end
      mismatch = compare_pins(case_cycle(), actual, exp_pins, '1);
      if (mismatch != "") fail_case(mismatch);
      if (!case_failed) begin
        mismatch = compare_push(
          case_cycle(),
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
        if (mismatch != "") fail_case(mismatch);
        else if (exp_push != 0) pushes_seen++;
      end
    end
  end

  // --------------------------------------------------- latency measures
  typedef enum int {
    REF_NONE,
    REF_RUN,
    REF_ABORT,
    REF_TRIG,
    REF_RESET
  } ref_e;

  string                          meas_name = "";
  ref_e                           meas_ref = REF_NONE;
  logic            [NUM_PINS-1:0] meas_mask = '0;
  bit                             meas_safe = 1'b0;
  int unsigned                    meas_max = 0;
  bit                             meas_armed = 1'b0;
  bit                             meas_started = 1'b0;
  longint unsigned                meas_edge0 = 0;
  time                            meas_time0 = 0;
  logic            [NUM_PINS-1:0] meas_snapshot = '0;

  // Called at the instant of the asynchronous reference event.
  function automatic void note_ref(ref_e kind);
    if (!meas_armed || meas_started || kind != meas_ref) return;
    meas_started = 1'b1;
    meas_edge0 = edge_count;
    meas_time0 = $time;
    meas_snapshot = dut_pins();
    if (meas_safe && pins_safe(meas_snapshot)) begin
      fail_case($sformatf("measure %s: pins already safe at the reference event", meas_name));
    end
  endfunction

  always @(negedge clk_i) begin
    logic [NUM_PINS-1:0] pins;
    longint unsigned edges;
    real delay_ns;
    bit done;
    if (case_active && meas_started && !case_failed) begin
      pins  = dut_pins();
      edges = edge_count - meas_edge0;
      done  = meas_safe ? pins_safe(pins) : (((pins ^ meas_snapshot) & meas_mask) != 0);
      if (done) begin
        delay_ns = real'(last_edge_time - meas_time0) / 1000.0;
        $display("MEASURE %s edges=%0d ns=%0.3f max=%0d %s", meas_name, edges, delay_ns, meas_max,
                 (edges <= meas_max) ? "ok" : "over");
        if (edges > meas_max) begin
          fail_case($sformatf("measure %s: %0d edges, limit %0d", meas_name, edges, meas_max));
        end
        meas_armed   = 1'b0;
        meas_started = 1'b0;
      end else if (edges > MEASURE_TIMEOUT) begin
        fail_case($sformatf("measure %s: no pin change within %0d edges", meas_name, edges));
        meas_armed   = 1'b0;
        meas_started = 1'b0;
      end
    end
  end

  // ------------------------------------------------------- SPI host
  // The reference instants of the RUN and ABORT latencies, and the frame
  // lines of the event log, as the host leaves them.
  always @(u_spi.cmd_rise_count) begin
    if (u_spi.cmd_byte == CMD_RUN) note_ref(REF_RUN);
    if (u_spi.cmd_byte == CMD_ABORT) note_ref(REF_ABORT);
  end

  always @(u_spi.frame_count) log_event(spi.frame_note);

  task automatic spi_frame(int nbits);
    bit missed;
    spi.frame_bits(nbits, 0, 0, missed);
  endtask

  task automatic spi_command(int nbytes);
    for (int i = 1; i < nbytes; i++) spi.tx_buf[i] = 8'h00;
    spi_frame(nbytes * 8);
  endtask

  // ------------------------------------------------ host-side results
  byte unsigned        status_bytes           [STATUS_BYTES];
  bit                  status_valid = 1'b0;
  byte unsigned        last_rx                [           8];
  int                  last_rx_len = 0;
  logic         [39:0] stream_records         [           $];
  real                 stream_rate = 0.0;
  bit                  stream_valid = 1'b0;
  int unsigned         dac_bad_allowed = 0;
  int unsigned         sample_check_index = 0;

  task automatic decode_stream(int count);
    int unsigned valid_count;
    time first_t;
    time last_t;
    logic [39:0] record;
    stream_records.delete();
    valid_count = 0;
    first_t = 0;
    last_t = 0;
    for (int k = 0; k < count; k++) begin
      record = {
        spi.rx_buf[2+5*k],
        spi.rx_buf[3+5*k],
        spi.rx_buf[4+5*k],
        spi.rx_buf[5+5*k],
        spi.rx_buf[6+5*k]
      };
      stream_records.push_back(record);
      if (record[REC_VALID_BIT]) begin
        if (valid_count == 0) first_t = spi.byte_first_rise[2+5*k];
        last_t = spi.byte_first_rise[2+5*k];
        valid_count++;
      end
    end
    stream_rate = (valid_count > 1) ? real'(valid_count - 1) * 1.0e12 / real'(last_t - first_t)
        : 0.0;
    stream_valid = 1'b1;
    log_event($sformatf("stream %0d records, %0d valid", count, valid_count));
  endtask

  // ------------------------------------------------------ case parsing
  string toks[$];

  function automatic void tokenize(string line);
    int  start;
    byte ch;
    toks.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      ch = (i < line.len()) ? line.getc(i) : 8'h20;
      if (ch == "#") ch = 8'h00;
      if (ch == 8'h20 || ch == 8'h09 || ch == 8'h0A || ch == 8'h0D || ch == 8'h00) begin
        if (start >= 0) toks.push_back(line.substr(start, i - 1));
        start = -1;
        if (ch == 8'h00) break;
      end else if (start < 0) begin
        start = i;
      end
    end
  endfunction

  function automatic bit parse_num(string text, output longint unsigned value);
    /* verilator no_inline_task */
    int unsigned digit;
    byte ch;
    value = 0;
    if (text.len() == 0) return 1'b0;
    if (text.len() > 2 && text.getc(0) == "0" && (text.getc(1) == "x" || text.getc(1) == "X")) begin
      for (int i = 2; i < text.len(); i++) begin
        ch = text.getc(i);
        if (ch >= "0" && ch <= "9") digit = ch - "0";
        else if (ch >= "a" && ch <= "f") digit = ch - "a" + 10;
        else if (ch >= "A" && ch <= "F") digit = ch - "A" + 10;
        else return 1'b0;
        value = value * 16 + digit;
      end
      return 1'b1;
    end
    for (int i = 0; i < text.len(); i++) begin
      ch = text.getc(i);
      if (ch < "0" || ch > "9") return 1'b0;
      value = value * 10 + (ch - "0");
    end
    return 1'b1;
  endfunction

  function automatic bit parse_real(string text, output real value);
    /* verilator no_inline_task */
    byte ch;
    int  dots;
    dots  = 0;
    value = 0.0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      ch = text.getc(i);
      if (ch == ".") dots++;
      else if (ch < "0" || ch > "9") return 1'b0;
    end
    if (dots > 1) return 1'b0;
    value = text.atoreal();
    return 1'b1;
  endfunction

  // Numeric argument i of the current line; a bad or missing one fails.
  function automatic longint unsigned arg(int i);
    longint unsigned value;
    if (i >= toks.size()) begin
      fail_case($sformatf("line %0d: missing argument %0d of '%s'", line_no, i, toks[0]));
      return 0;
    end
    if (!parse_num(toks[i], value)) begin
      fail_case($sformatf("line %0d: bad number '%s'", line_no, toks[i]));
      return 0;
    end
    return value;
  endfunction

  function automatic void need_args(int count);
    if (toks.size() != count + 1) begin
      fail_case(
          $sformatf(
          "line %0d: '%s' takes %0d arguments, got %0d", line_no, toks[0], count, toks.size() - 1));
    end
  endfunction

  function automatic bit need_status();
    if (!status_valid) fail_case($sformatf("line %0d: no status frame to check", line_no));
    return status_valid;
  endfunction

  function automatic void check_value(string what, longint unsigned expected,
                                      longint unsigned actual);
    if (expected != actual) begin
      fail_case($sformatf(
                "line %0d: %s expected 0x%0h actual 0x%0h", line_no, what, expected, actual));
    end
  endfunction

  function automatic logic [NUM_PINS-1:0] pin_mask(string name, output bit is_safe);
    /* verilator no_inline_task */
    is_safe = 1'b0;
    case (name)
      "oe": return MASK_OE;
      "hksel": return MASK_HK_SEL;
      "smpclk": return 22'(1) << PIN_SMPCLK;
      "sync": return 22'(1) << PIN_DAC_SYNC_N;
      "calen": return 22'(1) << PIN_CAL_EN;
      "running": return 22'(1) << PIN_RUNNING;
      "error": return 22'(1) << PIN_ERROR;
      "front": return MASK_FRONT;
      "action": return MASK_FRONT | (22'(1) << PIN_ERROR);
      "safe": begin
        is_safe = 1'b1;
        return SAFE_MASK;
      end
      default: return '0;
    endcase
  endfunction

  task automatic trig_set(logic level);
    wait_until(offgrid($time + TRIG_PHASE));
    if (level && !trig) begin
      trig = 1'b1;
      log_event("trig_i rises");
      note_ref(REF_TRIG);
    end else if (!level && trig) begin
      trig = 1'b0;
      log_event("trig_i falls");
    end
  endtask

  task automatic wait_stop(longint unsigned max_cycles);
    longint unsigned start;
    // Give a RUN whose frame just ended time to act.
    repeat (4) @(posedge clk_i);
    start = edge_count;
    while (exp_pins[PIN_RUNNING] && !case_failed) begin
      @(posedge clk_i);
      if (edge_count - start > max_cycles) begin
        fail_case($sformatf("line %0d: still running after %0d cycles", line_no, max_cycles));
      end
    end
  endtask

  task automatic exec_line();
    string cmd;
    longint unsigned value;
    longint unsigned value2;
    real rvalue;
    int count;
    bit bits_given;
    cmd = toks[0];
    case (cmd)
      "reset": begin
        count = (toks.size() > 1) ? int'(arg(1)) : 4;
        wait_offgrid();
        rst_ni = 1'b0;
        log_event("rst_ni low");
        note_ref(REF_RESET);
        repeat (count) @(posedge clk_i);
        wait_offgrid();
        rst_ni = 1'b1;
        log_event("rst_ni high");
      end
      "idle": begin
        need_args(1);
        value = arg(1);
        repeat (value) @(posedge clk_i);
      end
      "watchdog": begin
        need_args(1);
        watchdog_cycles = arg(1);
      end
      "seed": begin
        need_args(1);
        void'($urandom(int'(arg(1))));
      end
      "spi_period": begin
        need_args(1);
        if (!parse_real(toks[1], rvalue) || rvalue * 1000.0 < real'(4 * CLK_PERIOD) - 0.5) begin
          fail_case($sformatf("line %0d: SCK period '%s' below 4 core cycles", line_no, toks[1]));
        end else spi.period_ns = rvalue;
      end
      "spi_phase": begin
        need_args(1);
        if (!parse_real(toks[1], rvalue)) fail_case($sformatf("line %0d: bad phase", line_no));
        else spi.phase_ns = rvalue;
      end
      "nop", "run", "abort", "clear_flags", "clear_fifo": begin
        need_args(0);
        case (cmd)
          "nop": spi.tx_buf[0] = CMD_NOP;
          "run": spi.tx_buf[0] = CMD_RUN;
          "abort": spi.tx_buf[0] = CMD_ABORT;
          "clear_flags": spi.tx_buf[0] = CMD_CLEAR_FLAGS;
          default: spi.tx_buf[0] = CMD_CLEAR_FIFO;
        endcase
        spi_command(1);
        keep_rx();
      end
      "read_id": begin
        need_args(0);
        spi.tx_buf[0] = CMD_READ_ID;
        spi_command(6);
        keep_rx();
      end
      "write": begin
        need_args(2);
        write_word(arg(1), arg(2));
      end
      "prog": begin
        if (toks.size() < 3) fail_case($sformatf("line %0d: prog needs ADDR WORD", line_no));
        value = arg(1);
        for (int i = 2; i < toks.size() && !case_failed; i++) begin
          write_word(value + longint'(i - 2), arg(i));
        end
      end
      "read_word": begin
        need_args(1);
        spi.tx_buf[0] = CMD_READ_WORD;
        spi.tx_buf[1] = 8'(arg(1));
        for (int i = 2; i < 6; i++) spi.tx_buf[i] = 8'h00;
        spi_frame(6 * 8);
        keep_rx();
      end
      "status": begin
        need_args(0);
        spi.tx_buf[0] = CMD_READ_STATUS;
        spi_command(2 + STATUS_BYTES);
        for (int i = 0; i < STATUS_BYTES; i++) status_bytes[i] = spi.rx_buf[2+i];
        status_valid = 1'b1;
        keep_rx();
        log_event($sformatf(
                  "status state %0d err %0h pc %0d flags %02h level %0d",
                  status_bytes[0],
                  status_bytes[1],
                  status_bytes[2],
                  status_bytes[3],
                  status_bytes[4]
                  ));
      end
      "time": begin
        need_args(0);
        spi.tx_buf[0] = CMD_READ_TIME;
        spi_command(8);
        keep_rx();
      end
      "load_time": begin
        need_args(2);
        value = arg(1);
        value2 = arg(2);
        spi.tx_buf[0] = CMD_LOAD_TIME;
        for (int i = 0; i < 4; i++) spi.tx_buf[1+i] = 8'(value >> (24 - 8 * i));
        spi.tx_buf[5] = 8'(value2 >> 8);
        spi.tx_buf[6] = 8'(value2);
        spi_frame(7 * 8);
        keep_rx();
      end
      "stream": begin
        need_args(1);
        value = arg(1);
        if (value > (MAX_BYTES - 2) / 5) fail_case($sformatf("line %0d: stream too long", line_no));
        else begin
          spi.tx_buf[0] = CMD_STREAM;
          spi_command(2 + 5 * int'(value));
          keep_rx();
          decode_stream(int'(value));
        end
      end
      "frame": begin
        // bits=0 is a frame with CS_n low and no SCK pulse.
        count = 0;
        value2 = 0;
        bits_given = 1'b0;
        for (int i = 1; i < toks.size() && !case_failed; i++) begin
          if (toks[i].len() > 5 && toks[i].substr(0, 4) == "bits=") begin
            bits_given = 1'b1;
            if (!parse_num(toks[i].substr(5, toks[i].len() - 1), value2)) begin
              fail_case($sformatf("line %0d: bad bit count", line_no));
            end
          end else begin
            spi.tx_buf[count] = 8'(arg(i));
            count++;
          end
        end
        if (count == 0) fail_case($sformatf("line %0d: frame needs bytes", line_no));
        if (!bits_given) value2 = longint'(count * 8);
        if (value2 > longint'(count * 8))
          fail_case($sformatf("line %0d: bits= too large", line_no));
        if (!case_failed) begin
          spi_frame(int'(value2));
          keep_rx();
        end
      end
      "trig": begin
        need_args(1);
        trig_set(arg(1) != 0);
      end
      "trig_pulse": begin
        need_args(2);
        value  = arg(1);
        value2 = arg(2);
        fork
          begin
            repeat (value) @(posedge clk_i);
            trig_set(1'b1);
            repeat (value2) @(posedge clk_i);
            trig_set(1'b0);
          end
        join_none
      end
      "wait_stop": begin
        need_args(1);
        wait_stop(arg(1));
      end
      "expect_state": begin
        need_args(1);
        if (need_status()) check_value("state", arg(1), status_bytes[0] & 8'h07);
      end
      "expect_err": begin
        need_args(2);
        if (need_status()) begin
          check_value("error code", arg(1), status_bytes[1] & 8'h0F);
          check_value("error PC", arg(2), status_bytes[2] & 8'h7F);
        end
      end
      "expect_flags": begin
        need_args(2);
        if (need_status()) check_value("sticky flags", arg(2), status_bytes[3] & arg(1));
      end
      "expect_level": begin
        need_args(1);
        if (need_status()) check_value("FIFO level", arg(1), status_bytes[4] & 8'h7F);
      end
      "expect_dropped": begin
        need_args(1);
        if (need_status()) check_value("dropped count", arg(1), {status_bytes[5], status_bytes[6]});
      end
      "expect_fail_count": begin
        need_args(1);
        if (need_status()) check_value("fail count", arg(1), {status_bytes[7], status_bytes[8]});
      end
      "expect_first_fail": begin
        need_args(2);
        if (need_status()) begin
          check_value("first fail recorded", arg(1), status_bytes[9] >> 7);
          check_value("first-fail PC", arg(2), status_bytes[9] & 8'h3F);
        end
      end
      "expect_status": begin
        need_args(3);
        if (need_status()) begin
          check_value($sformatf("status byte %0d", arg(1)), arg(3), status_bytes[arg(1
                      )%STATUS_BYTES] & arg(2));
        end
      end
      "expect_summary": begin
        need_args(2);
        if (last_rx_len < 1) fail_case($sformatf("line %0d: no frame to check", line_no));
        else check_value("status summary", arg(2), last_rx[0] & arg(1));
      end
      "expect_rx": begin
        need_args(2);
        value = arg(1);
        if (value >= longint'(last_rx_len)) begin
          fail_case($sformatf("line %0d: last frame has no byte %0d", line_no, value));
        end else check_value($sformatf("MISO byte %0d", value), arg(2), last_rx[value]);
      end
      "expect_word": begin
        need_args(1);
        if (last_rx_len < 6) fail_case($sformatf("line %0d: no read_word frame", line_no));
        else check_value("read word", arg(1), {last_rx[3], last_rx[4], last_rx[5]});
      end
      "expect_time": begin
        // coarse, and fine within [FINE_MIN, FINE_MAX]
        need_args(3);
        if (last_rx_len < 8) fail_case($sformatf("line %0d: no time frame", line_no));
        else begin
          check_value("coarse time", arg(1), {last_rx[2], last_rx[3], last_rx[4], last_rx[5]});
          value = {last_rx[6], last_rx[7]};
          if (value < arg(2) || value > arg(3)) begin
            fail_case(
                $sformatf(
                "line %0d: fine time 0x%0h outside [0x%0h, 0x%0h]", line_no, value, arg(2), arg(3)
                ));
          end
        end
      end
      "expect_records": begin
        need_args(1);
        count = 0;
        foreach (stream_records[k]) if (stream_records[k][REC_VALID_BIT]) count++;
        if (!stream_valid) fail_case($sformatf("line %0d: no stream to check", line_no));
        else check_value("valid records", arg(1), longint'(count));
      end
      "expect_record": begin
        // IDX TAG FLAGS [PAYLOAD_MASK PAYLOAD]; FLAGS is record bits [35:32]
        if (toks.size() != 4 && toks.size() != 6) begin
          fail_case($sformatf("line %0d: expect_record IDX TAG FLAGS [MASK VALUE]", line_no));
        end else begin
          value = arg(1);
          if (!stream_valid || value >= longint'(stream_records.size())) begin
            fail_case($sformatf("line %0d: no streamed record %0d", line_no, value));
          end else begin
            check_value($sformatf("record %0d tag", value), arg(2), stream_records[value][39:36]);
            check_value($sformatf("record %0d flags", value), arg(3), stream_records[value][35:32]);
            if (toks.size() == 6) begin
              check_value($sformatf("record %0d payload", value), arg(5),
                          stream_records[value][31:0] & arg(4));
            end
          end
        end
      end
      "expect_samples": begin
        // The streamed sample records, in order, carry the values the ADC
        // drove at its capture edges.
        need_args(0);
        if (!stream_valid) fail_case($sformatf("line %0d: no stream to check", line_no));
        foreach (stream_records[k]) begin
          if (!case_failed && stream_records[k][REC_VALID_BIT]
              && stream_records[k][39:36] < TAG_TS_COARSE) begin
            if (sample_check_index >= u_adc.capture_src.size()) begin
              fail_case($sformatf("line %0d: record %0d has no ADC capture", line_no, k));
            end else begin
              check_value($sformatf("record %0d source", k),
                          longint'(u_adc.capture_src[sample_check_index]),
                          longint'(stream_records[k][39:36]));
              check_value($sformatf("record %0d sample", k),
                          longint'(u_adc.capture_value[sample_check_index]),
                          longint'(stream_records[k][SAMPLE_W-1:0]));
              sample_check_index++;
            end
          end
        end
      end
      "expect_rate": begin
        need_args(1);
        if (!stream_valid) fail_case($sformatf("line %0d: no stream to check", line_no));
        else begin
          $display("MEASURE readback records_per_s=%0.1f min=%0d %s", stream_rate, arg(1),
                   (stream_rate >= real'(arg(1))) ? "ok" : "under");
          if (stream_rate < real'(arg(1))) begin
            fail_case($sformatf(
                      "line %0d: stream rate %0.1f/s below %0d/s", line_no, stream_rate, arg(1)));
          end
        end
      end
      "expect_dac_words": begin
        need_args(1);
        check_value("DAC words", arg(1), longint'(u_dac.word_count));
      end
      "expect_dac_word": begin
        need_args(2);
        value = arg(1);
        if (value >= longint'(u_dac.word_count)) begin
          fail_case($sformatf("line %0d: DAC word %0d not received", line_no, value));
        end else check_value($sformatf("DAC word %0d", value), arg(2), u_dac.words[value]);
      end
      "expect_dac_bad": begin
        need_args(1);
        dac_bad_allowed = int'(arg(1));
        check_value("bad DAC frames", arg(1), longint'(u_dac.bad_frames));
      end
      "expect_dac_bad_max": begin
        // A stop at a random time may or may not cut a frame: a bound, not a
        // count. The model's deserializer still fixes the exact count.
        need_args(1);
        dac_bad_allowed = int'(arg(1));
        if (longint'(u_dac.bad_frames) > arg(1)) begin
          fail_case(
              $sformatf(
              "line %0d: bad DAC frames %0d, at most %0d allowed", line_no, u_dac.bad_frames, arg(1)
              ));
        end
      end
      "measure": begin
        need_args(4);
        if (meas_armed)
          fail_case($sformatf("line %0d: measure %s still pending", line_no, meas_name));
        meas_name = toks[1];
        case (toks[2])
          "run":   meas_ref = REF_RUN;
          "abort": meas_ref = REF_ABORT;
          "trig":  meas_ref = REF_TRIG;
          "reset": meas_ref = REF_RESET;
          default: begin
            meas_ref = REF_NONE;
            fail_case($sformatf("line %0d: unknown reference '%s'", line_no, toks[2]));
          end
        endcase
        meas_mask = pin_mask(toks[3], meas_safe);
        if (meas_mask == '0) fail_case($sformatf("line %0d: unknown pins '%s'", line_no, toks[3]));
        meas_max = int'(arg(4));
        meas_armed = 1'b1;
        meas_started = 1'b0;
      end
      "end": begin
        need_args(0);
      end
      default: fail_case($sformatf("line %0d: unknown line '%s'", line_no, cmd));
    endcase
  endtask

  task automatic write_word(longint unsigned addr, longint unsigned word);
    spi.tx_buf[0] = CMD_WRITE_WORD;
    spi.tx_buf[1] = 8'(addr);
    spi.tx_buf[2] = 8'(word >> 16);
    spi.tx_buf[3] = 8'(word >> 8);
    spi.tx_buf[4] = 8'(word);
    spi_frame(5 * 8);
    keep_rx();
  endtask

  function automatic void keep_rx();
    last_rx_len = (spi.rx_len < 8) ? spi.rx_len : 8;
    for (int i = 0; i < last_rx_len; i++) last_rx[i] = spi.rx_buf[i];
  endfunction

  task automatic interpret(string path);
    int fd;
    int got;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail_case($sformatf("cannot open case file %s", path));
      return;
    end
    line_no = 0;
    while (!case_failed) begin
      line = "";
      got  = $fgets(line, fd);
      if (got == 0) break;
      line_no++;
      tokenize(line);
      if (toks.size() == 0) continue;
      exec_line();
      if (toks[0] == "end") break;
    end
    $fclose(fd);
  endtask

  // ------------------------------------------------------- case runner
  int unsigned cases_passed = 0;
  int unsigned cases_failed = 0;

  function automatic string base_name(string path);
    /* verilator no_inline_task */
    int start;
    int stop;
    start = 0;
    stop  = path.len();
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == "/") start = i + 1;
    if (stop - start > 5 && path.substr(stop - 5, stop - 1) == ".case") stop -= 5;
    return path.substr(start, stop - 1);
  endfunction

  task automatic bench_reset();
    wait_offgrid();
    bench_clear = 1'b1;
    rst_ni = 1'b0;
    u_spi.cs_n = 1'b1;
    u_spi.sck = 1'b0;
    u_spi.mosi = 1'b0;
    trig = 1'b0;
    model_reinit = 1'b1;
    meas_armed = 1'b0;
    meas_started = 1'b0;
    status_valid = 1'b0;
    stream_valid = 1'b0;
    last_rx_len = 0;
    dac_bad_allowed = 0;
    sample_check_index = 0;
    spi.set_default_rate();
    watchdog_cycles = DEFAULT_WATCHDOG;
    log_count = 0;
    pushes_seen = 0;
    repeat (4) @(posedge clk_i);
    wait_offgrid();
    bench_clear = 1'b0;
    case_edge0 = edge_count;
    case_active = 1'b1;
    rst_ni = 1'b1;
    log_event("reset released");
  endtask

  // The design's DAC must receive the model's words one for one: the same
  // number of complete frames with the same values in order, and the same
  // number of frames that were not DAC_FRAME_LEN bits.
  function automatic void compare_dac_words();
    int unsigned stored;
    if (u_dac.word_count != u_dac_model.word_count) begin
      fail_case($sformatf(
                "DAC received %0d complete words, the model's pins %0d",
                u_dac.word_count,
                u_dac_model.word_count
                ));
      return;
    end
    if (u_dac.bad_frames != u_dac_model.bad_frames
        || u_dac.last_bad_bits != u_dac_model.last_bad_bits) begin
      fail_case($sformatf(
                "DAC received %0d bad frames (last %0d bits), the model's pins %0d (last %0d bits)",
                u_dac.bad_frames,
                u_dac.last_bad_bits,
                u_dac_model.bad_frames,
                u_dac_model.last_bad_bits
                ));
      return;
    end
    stored = (u_dac.word_count < u_dac.MAX_WORDS) ? u_dac.word_count : u_dac.MAX_WORDS;
    for (int unsigned i = 0; i < stored; i++) begin
      if (u_dac.words[i] !== u_dac_model.words[i]) begin
        fail_case($sformatf(
                  "DAC word %0d is 0x%0h, the model's pins give 0x%0h",
                  i,
                  u_dac.words[i],
                  u_dac_model.words[i]
                  ));
        return;
      end
    end
  endfunction

  task automatic run_case(string path);
    case_name   = base_name(path);
    case_failed = 1'b0;
    fail_reason = "";
    case_active = 1'b0;
    $display("START %s", case_name);
    bench_reset();
    fork
      interpret(path);
      wait (case_failed);
      begin
        while (case_cycle() <= watchdog_cycles) @(posedge clk_i);
        fail_case($sformatf("watchdog: case still busy after %0d cycles", watchdog_cycles));
      end
    join_any
    disable fork;
    // Let the last frame's effects reach the pins and be compared.
    if (!case_failed) repeat (8) @(posedge clk_i);
    if (!case_failed && meas_armed) fail_case($sformatf("measure %s never completed", meas_name));
    if (!case_failed && u_dac.bad_frames > dac_bad_allowed) begin
      fail_case($sformatf(
                "DAC received %0d frames that were not %0d bits (last had %0d)",
                u_dac.bad_frames,
                DAC_FRAME_LEN_P,
                u_dac.last_bad_bits
                ));
    end
    if (!case_failed) compare_dac_words();
    if (!case_failed && u_adc.contention_count != 0) begin
      fail_case($sformatf("ADC bus contention in %0d cycles", u_adc.contention_count));
    end
    if (!case_failed && u_adc.undriven_capture_count != 0) begin
      fail_case($sformatf(
                "ADC captured %0d times while no source drove the bus", u_adc.undriven_capture_count
                ));
    end
    // The report of the first failure, with the events that led to it.
    if (case_failed) begin
      $display("CASE %s: %s (line %0d)", case_name, fail_reason, line_no);
      $display("  model: state %0d, error 0x%0h at PC %0d, FIFO level %0d, flags 0x%02h",
               elver_model_state(), elver_model_err_code(), elver_model_err_pc(),
               elver_model_fifo_level(), elver_model_flags());
      dump_log();
      // The verdict is already FAIL; the design and the model run on so that
      // the checks that report on a later edge (bound assertions, the ADC's
      // capture check) show what the failure does. An assertion stops the
      // simulator inside this case, before its FAIL line, so the runner
      // charges the stop to this case.
      repeat (POST_FAIL_EDGES) @(posedge clk_i);
      @(negedge clk_i);
    end
    case_active = 1'b0;
    if (case_failed) begin
      cases_failed++;
      $display("FAIL %s: %s", case_name, fail_reason);
    end else begin
      cases_passed++;
      $display("PASS %s: %0d cycles, %0d pushes, %0d DAC words, %0d bad DAC frames", case_name,
               case_cycle(), pushes_seen, u_dac.word_count, u_dac.bad_frames);
    end
  endtask

  // --------------------------------------------------------- VCD of DAC
  int vcd_fd = 0;
  logic [2:0] vcd_last = 3'b000;

  function automatic void vcd_values(time stamp, logic [2:0] pins);
    $fdisplay(vcd_fd, "#%0d", stamp / 1000);
    $fdisplay(vcd_fd, "%0b!", pins[0]);
    $fdisplay(vcd_fd, "%0b\"", pins[1]);
    $fdisplay(vcd_fd, "%0b#", pins[2]);
  endfunction

  always @(negedge clk_i) begin
    if (vcd_fd != 0 && model_live && {dac_sync_n, dac_sck, dac_sdo} != vcd_last) begin
      vcd_last = {dac_sync_n, dac_sck, dac_sdo};
      vcd_values(last_edge_time, vcd_last);
    end
  end

  // ------------------------------------------------------------- main
  initial begin
    string case_path;
    string list_path;
    string file_path;
    string line;
    int fd;
    int got;
    if ($value$plusargs("vcd=%s", file_path)) begin
      vcd_fd = $fopen(file_path, "w");
      if (vcd_fd == 0) $fatal(1, "cannot write %s", file_path);
      // Times in ns: edges sit on 20.345 ns steps, ns resolution is ample for
      // decoding and keeps sample-based readers small.
      $fdisplay(vcd_fd, "$timescale 1 ns $end");
      $fdisplay(vcd_fd, "$scope module tb_top $end");
      $fdisplay(vcd_fd, "$var wire 1 ! dac_sdo_o $end");
      $fdisplay(vcd_fd, "$var wire 1 \" dac_sck_o $end");
      $fdisplay(vcd_fd, "$var wire 1 # dac_sync_no $end");
      $fdisplay(vcd_fd, "$upscope $end");
      $fdisplay(vcd_fd, "$enddefinitions $end");
      vcd_last = 3'b100;
      vcd_values(0, vcd_last);
    end
    if ($value$plusargs("dac_words=%s", file_path)) begin
      u_dac_model.out_fd = $fopen(file_path, "w");
      if (u_dac_model.out_fd == 0) $fatal(1, "cannot write %s", file_path);
    end
    if ($value$plusargs("case=%s", case_path)) begin
      run_case(case_path);
    end else if ($value$plusargs("list=%s", list_path)) begin
      fd = $fopen(list_path, "r");
      if (fd == 0) begin
        $display("FAIL %s: cannot open case list", list_path);
        cases_failed++;
      end else begin
        while (1) begin
          line = "";
          got  = $fgets(line, fd);
          if (got == 0) break;
          tokenize(line);
          if (toks.size() == 0) continue;
          run_case(toks[0]);
        end
        $fclose(fd);
      end
    end else begin
      $display("FAIL tb: give +case=FILE or +list=FILE");
      cases_failed++;
    end
    if (vcd_fd != 0) $fclose(vcd_fd);
    if (u_dac_model.out_fd != 0) $fclose(u_dac_model.out_fd);
    $display("TB_DONE %0d passed, %0d failed", cases_passed, cases_failed);
    $finish;
  end

endmodule
