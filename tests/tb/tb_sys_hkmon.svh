// HK limit monitor scenarios of tb_sys: housekeeping samples through a
// behavioral HK ADC, limits programmed over APB (region 0x1000), and a
// reference of the HK monitor page (sections 4 to 7) that takes the model's
// pushes and predicts every register, hk_alarm_o, hk_irq_o and the stop pulse.

localparam logic [15:0] HK_BASE = 16'h1000;
localparam logic [11:0] HK_ALARM = 12'h000;
localparam logic [11:0] HK_ACTIVE = 12'h004;
localparam logic [11:0] HK_LIM_EN = 12'h008;
localparam logic [11:0] HK_IRQ_EN = 12'h00C;
localparam logic [11:0] HK_STOP_EN = 12'h010;
localparam logic [11:0] HK_INPUT_BASE = 12'h100;
localparam logic [11:0] HK_INPUT_STRIDE = 12'h020;
localparam logic [4:0] HK_CFG = 5'h00;
localparam logic [4:0] HK_LOW = 5'h04;
localparam logic [4:0] HK_HIGH = 5'h08;
localparam logic [4:0] HK_HYST = 5'h0C;
localparam logic [4:0] HK_LAST = 5'h10;
localparam logic [4:0] HK_PEAK = 5'h14;
localparam logic [4:0] HK_VCOUNT = 5'h18;
localparam logic [4:0] HK_CLEAR = 5'h1C;
localparam int unsigned HK_LIMITS = 8;
localparam logic [13:0] HK_FULL = 14'h3FFF;

// ----------------------------------------------------- behavioral HK ADC
// While HK's enable is low the bus carries the value of the selected input;
// each sample-clock rise takes the input's next value from its queue (the
// last one stays when it runs dry) or, with a band set, a random value in
// the input's band.
bit          hk_adc_on = 1'b0;
logic [13:0] hk_value           [4];
logic [13:0] hk_queue           [4] [$];
int          hk_band_lo         [4];
int          hk_band_hi         [4];
bit          hk_band_on         [4];
logic        hk_smpclk_q = 1'b0;

function automatic logic [13:0] hk_code(input int value);
  return 14'(value);
endfunction

always @(negedge clk) begin
  #1;
  if (hk_adc_on) begin
    if (adc_smpclk && !hk_smpclk_q && !adc_oeb_hk_n) begin
      if (hk_queue[adc_hk_sel].size() != 0) hk_value[adc_hk_sel] = hk_queue[adc_hk_sel].pop_front();
      else if (hk_band_on[adc_hk_sel])
        hk_value[adc_hk_sel] = hk_code(
          hk_band_lo[adc_hk_sel] + int'($urandom_range(
              32'(hk_band_hi[adc_hk_sel] - hk_band_lo[adc_hk_sel])))
        );
    end
    if (!adc_oeb_hk_n) adc_data = hk_value[adc_hk_sel];
  end
  hk_smpclk_q = adc_smpclk;
end

// ----------------------------------------------------------- reference
bit                 hk_ref_on = 1'b0;
logic        [ 7:0] hkr_alarm;
logic        [ 7:0] hkr_active;
logic        [ 7:0] hkr_lim_en;
logic        [ 7:0] hkr_irq_en;
logic        [ 7:0] hkr_stop_en;
logic        [ 3:0] hkr_run          [HK_LIMITS];
logic        [15:0] hkr_vcount       [HK_LIMITS];
logic        [ 3:0] hkr_persist      [        4];
logic               hkr_signed       [        4];
logic        [13:0] hkr_low          [        4];
logic        [13:0] hkr_high         [        4];
logic        [13:0] hkr_hyst         [        4];
logic        [13:0] hkr_last         [        4];
logic        [13:0] hkr_min          [        4];
logic        [13:0] hkr_max          [        4];
logic               hkr_valid        [        4];
// The three outputs predicted for the current cycle.
logic               hkr_alarm_pin;
logic               hkr_irq_pin;
logic               hkr_stop_pin;
logic               hkr_setup_q;
// Events seen, so that a scenario can require what it meant to show.
int unsigned        hk_onsets;
int unsigned        hk_ends;
int unsigned        hk_stops;
int unsigned        hk_samples;
int unsigned        hk_stop_cycle;

function automatic int hk_value_of(input logic [13:0] code, input logic is_signed);
  return is_signed ? int'($signed(code)) : int'(code);
endfunction

task automatic hk_ref_reset();
  hkr_alarm   = '0;
  hkr_active  = '0;
  hkr_lim_en  = '0;
  hkr_irq_en  = '0;
  hkr_stop_en = '0;
  for (int b = 0; b < HK_LIMITS; b++) begin
    hkr_run[b] = '0;
    hkr_vcount[b] = '0;
  end
  for (int i = 0; i < 4; i++) begin
    hkr_persist[i] = '0;
    hkr_signed[i] = 1'b0;
    hkr_low[i] = '0;
    hkr_high[i] = HK_FULL;
    hkr_hyst[i] = '0;
    hkr_last[i] = '0;
    hkr_min[i] = '0;
    hkr_max[i] = '0;
    hkr_valid[i] = 1'b0;
  end
  hkr_alarm_pin = 1'b0;
  hkr_irq_pin   = 1'b0;
  hkr_stop_pin  = 1'b0;
  hkr_setup_q   = 1'b0;
endtask

// Register value of the current cycle at an offset; err for an unmapped one.
function automatic logic [31:0] hk_ref_read(input logic [11:0] offset, output bit err);
  logic [11:0] word;
  int input_index;
  word = {offset[11:2], 2'b00};
  err  = 1'b0;
  case (word)
    HK_ALARM: return 32'(hkr_alarm);
    HK_ACTIVE: return 32'(hkr_active);
    HK_LIM_EN: return 32'(hkr_lim_en);
    HK_IRQ_EN: return 32'(hkr_irq_en);
    HK_STOP_EN: return 32'(hkr_stop_en);
    default: ;
  endcase
  if (word >= HK_INPUT_BASE && word < HK_INPUT_BASE + 4 * HK_INPUT_STRIDE) begin
    input_index = int'((word - HK_INPUT_BASE) / HK_INPUT_STRIDE);
    case (5'(word - HK_INPUT_BASE - 12'(input_index) * HK_INPUT_STRIDE))
      HK_CFG: return {23'd0, hkr_signed[input_index], 4'd0, hkr_persist[input_index]};
      HK_LOW: return 32'(hkr_low[input_index]);
      HK_HIGH: return 32'(hkr_high[input_index]);
      HK_HYST: return 32'(hkr_hyst[input_index]);
      HK_LAST: return 32'(hkr_last[input_index]);
      HK_PEAK:
      return {hkr_valid[input_index], 1'b0, hkr_max[input_index], 2'b00, hkr_min[input_index]};
      HK_VCOUNT: return {hkr_vcount[4+input_index], hkr_vcount[input_index]};
      default: return 32'd0;  // CLEAR reads 0
    endcase
  end
  err = 1'b1;
  return 32'd0;
endfunction

// One cycle of the monitor: checks the outputs of this cycle, then takes
// the record on the observation port and the APB access of this cycle to
// the state of the next one.
task automatic hk_ref_cycle();
  bit sample;
  int input_index;
  int s;
  bit setup;
  bit access;
  bit write;
  logic [11:0] offset;
  logic [31:0] wdata;
  logic [7:0] alarm_w1c;
  logic [3:0] clear_lo;
  logic [3:0] clear_hi;
  logic [3:0] clear_peak;
  logic [7:0] onset;
  logic [7:0] active_next;
  logic [7:0] alarm_next;
  logic [7:0] lim_en_next;
  logic [7:0] irq_en_next;
  logic [3:0] run_next[HK_LIMITS];
  if (!rst_n) begin
    hk_ref_reset();
    return;
  end
  // Outputs of this cycle.
  if (hk_alarm !== hkr_alarm_pin)
    fail_stop($sformatf("hk_alarm_o %b, HK reference %b", hk_alarm, hkr_alarm_pin));
  if (hk_irq !== hkr_irq_pin)
    fail_stop($sformatf("hk_irq_o %b, HK reference %b", hk_irq, hkr_irq_pin));
  if (u_dut.hk_stop !== hkr_stop_pin)
    fail_stop($sformatf("HK monitor stop request %b, HK reference %b", u_dut.hk_stop, hkr_stop_pin
              ));
  // APB of this cycle (region 0x1).
  setup = apb_psel && !apb_penable && apb_paddr[15:12] == HK_BASE[15:12];
  access = apb_psel && apb_penable && hkr_setup_q && apb_paddr[15:12] == HK_BASE[15:12];
  hkr_setup_q = setup;
  write = access && apb_pwrite;
  offset = {apb_paddr[11:2], 2'b00};
  wdata = apb_pwdata;
  if (setup && !apb_pwrite) begin
    bit err;
    apb_expect_data = hk_ref_read(offset, err);
    apb_expect_err  = err;
    apb_expect_set  = 1'b1;
  end
  if (setup && apb_pwrite) begin
    bit err;
    void'(hk_ref_read(offset, err));
    // A write to an RO register fails too (HK monitor page, section 5).
    if (offset == HK_ACTIVE || (offset >= HK_INPUT_BASE && offset < 12'h180
          && (offset[4:0] == HK_LAST || offset[4:0] == HK_PEAK || offset[4:0] == HK_VCOUNT)))
      err = 1'b1;
    apb_expect_data = 32'd0;
    apb_expect_err  = err;
    apb_expect_set  = 1'b1;
  end
  alarm_w1c = '0;
  clear_lo = '0;
  clear_hi = '0;
  clear_peak = '0;
  lim_en_next = hkr_lim_en;
  irq_en_next = hkr_irq_en;
  if (write) begin
    if (offset == HK_ALARM) alarm_w1c = wdata[7:0];
    if (offset == HK_LIM_EN) lim_en_next = wdata[7:0];
    if (offset == HK_IRQ_EN) irq_en_next = wdata[7:0];
    if (offset >= HK_INPUT_BASE && offset < 12'h180 && offset[4:0] == HK_CLEAR) begin
      input_index = int'(offset[6:5]);
      clear_lo[input_index] = wdata[0];
      clear_hi[input_index] = wdata[1];
      clear_peak[input_index] = wdata[2];
    end
  end
  // The record of this cycle: an HK sample of input i (section 4).
  sample = exp_push != 0 && exp_pair == 0 && exp_tag >= 8 && exp_tag <= 11;
  input_index = sample ? exp_tag - 8 : 0;
  s = hk_value_of(14'(exp_payload), hkr_signed[input_index]);
  if (sample) hk_samples++;
  onset = '0;
  active_next = hkr_active;
  for (int b = 0; b < HK_LIMITS; b++) begin
    int i;
    bit high_limit;
    bit violates;
    bit back_inside;
    int low_value;
    int high_value;
    int hyst_value;
    i = b % 4;
    high_limit = b >= 4;
    low_value = hk_value_of(hkr_low[i], hkr_signed[i]);
    high_value = hk_value_of(hkr_high[i], hkr_signed[i]);
    hyst_value = int'(hkr_hyst[i]);
    run_next[b] = hkr_run[b];
    if (clear_lo[i] && !high_limit) hkr_vcount[b] = '0;
    if (clear_hi[i] && high_limit) hkr_vcount[b] = '0;
    if (!hkr_lim_en[b]) begin
      run_next[b] = '0;
      active_next[b] = 1'b0;
    end else if (sample && input_index == i) begin
      violates = high_limit ? s > high_value : s < low_value;
      back_inside = high_limit ? s <= high_value - hyst_value : s >= low_value + hyst_value;
      if (!hkr_active[b]) begin
        if (violates && int'(hkr_run[b]) + 1 >= int'(hkr_persist[i]) + 1) begin
          onset[b] = 1'b1;
          active_next[b] = 1'b1;
          run_next[b] = '0;
          hk_onsets++;
        end else if (violates) begin
          run_next[b] = hkr_run[b] + 4'd1;
        end else begin
          run_next[b] = '0;
        end
      end else if (back_inside) begin
        active_next[b] = 1'b0;
        hk_ends++;
      end
      if (violates && hkr_vcount[b] != 16'hFFFF) hkr_vcount[b] = hkr_vcount[b] + 16'd1;
    end
  end
  alarm_next = (hkr_alarm & ~alarm_w1c) | onset | (hkr_active & hkr_lim_en);
  // LAST and peak hold, in the input's format of this cycle.
  for (int i = 0; i < 4; i++) begin
    if (clear_peak[i]) begin
      hkr_valid[i] = 1'b0;
      hkr_min[i]   = '0;
      hkr_max[i]   = '0;
    end
  end
  if (sample) begin
    hkr_last[input_index] = 14'(exp_payload);
    if (!hkr_valid[input_index]) begin
      hkr_min[input_index]   = 14'(exp_payload);
      hkr_max[input_index]   = 14'(exp_payload);
      hkr_valid[input_index] = 1'b1;
    end else begin
      if (s < hk_value_of(hkr_min[input_index], hkr_signed[input_index]))
        hkr_min[input_index] = 14'(exp_payload);
      if (s > hk_value_of(hkr_max[input_index], hkr_signed[input_index]))
        hkr_max[input_index] = 14'(exp_payload);
    end
  end
  hkr_stop_pin = |(onset & hkr_stop_en);
  if (hkr_stop_pin) begin
    hk_stops++;
    hk_stop_cycle = cycle + 1;
  end
  // Register writes take effect on the edge that ends the access phase.
  if (write) begin
    if (offset == HK_STOP_EN) hkr_stop_en = wdata[7:0];
    if (offset >= HK_INPUT_BASE && offset < 12'h180) begin
      input_index = int'(offset[6:5]);
      case (offset[4:0])
        HK_CFG: begin
          hkr_persist[input_index] = wdata[3:0];
          hkr_signed[input_index]  = wdata[8];
        end
        HK_LOW:  hkr_low[input_index] = wdata[13:0];
        HK_HIGH: hkr_high[input_index] = wdata[13:0];
        HK_HYST: hkr_hyst[input_index] = wdata[13:0];
        default: ;
      endcase
    end
  end
  hkr_alarm  = alarm_next;
  hkr_active = active_next;
  hkr_lim_en = lim_en_next;
  hkr_irq_en = irq_en_next;
  for (int b = 0; b < HK_LIMITS; b++) hkr_run[b] = run_next[b];
  hkr_alarm_pin = |(hkr_alarm & hkr_lim_en);
  hkr_irq_pin   = |(hkr_alarm & hkr_irq_en);
endtask

always @(negedge clk) begin
  #(REF_DELAY);
  if (hk_ref_on) hk_ref_cycle();
end

// ----------------------------------------------------------- helpers
function automatic logic [15:0] hk_input_addr(input int input_index, input logic [4:0] reg_offset);
  return HK_BASE + 16'(HK_INPUT_BASE) + 16'(input_index) * 16'(HK_INPUT_STRIDE) + 16'(reg_offset);
endfunction

task automatic hk_config(input int input_index, input int persist, input bit is_signed,
                         input int low, input int high, input int hyst);
  apb_write(hk_input_addr(input_index, HK_CFG), {23'd0, is_signed, 4'd0, 4'(persist)});
  apb_write(hk_input_addr(input_index, HK_LOW), 32'(hk_code(low)));
  apb_write(hk_input_addr(input_index, HK_HIGH), 32'(hk_code(high)));
  apb_write(hk_input_addr(input_index, HK_HYST), 32'(hyst));
endtask

// Every register of the monitor read and compared with the reference.
task automatic hk_read_all();
  logic [31:0] rdata;
  apb_read_expect(HK_BASE + 16'(HK_ALARM), "ALARM", rdata);
  apb_read_expect(HK_BASE + 16'(HK_ACTIVE), "ACTIVE", rdata);
  apb_read_expect(HK_BASE + 16'(HK_LIM_EN), "LIM_EN", rdata);
  apb_read_expect(HK_BASE + 16'(HK_IRQ_EN), "IRQ_EN", rdata);
  apb_read_expect(HK_BASE + 16'(HK_STOP_EN), "STOP_EN", rdata);
  for (int i = 0; i < 4; i++) begin
    apb_read_expect(hk_input_addr(i, HK_CFG), $sformatf("HK%0d CFG", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_LOW), $sformatf("HK%0d LOW", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_HIGH), $sformatf("HK%0d HIGH", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_HYST), $sformatf("HK%0d HYST", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_LAST), $sformatf("HK%0d LAST", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_PEAK), $sformatf("HK%0d PEAK", i), rdata);
    apb_read_expect(hk_input_addr(i, HK_VCOUNT), $sformatf("HK%0d VCOUNT", i), rdata);
  end
endtask

task automatic hk_start();
  companion_start();
  hk_ref_reset();
  hk_onsets = 0;
  hk_ends = 0;
  hk_stops = 0;
  hk_samples = 0;
  for (int i = 0; i < 4; i++) begin
    hk_value[i] = '0;
    hk_queue[i].delete();
    hk_band_on[i] = 1'b0;
    hk_band_lo[i] = 0;
    hk_band_hi[i] = 16383;
  end
  hk_adc_on = 1'b1;
  hk_ref_on = 1'b1;
endtask

// The four inputs in turn, `rounds` times: SEL HKi; SAMPLE.
task automatic hk_round_program(input int rounds);
  logic [23:0] words[$];
  words.push_back(24'hC90000 | 24'(rounds));
  for (int i = 0; i < 4; i++) begin
    words.push_back(24'h400008 + 24'(i));
    words.push_back(24'h500000);
  end
  words.push_back(24'hA00000);
  words.push_back(24'h900000);
  companion_program(words);
endtask

// ------------------------------------------------------------ scenarios
// Limits, persistence, hysteresis, signed format, sticky flags, counters,
// LAST and peak hold against random samples around the limits, with APB
// accesses while the program runs.
task automatic scn_hkmon_limits();
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  logic [31:0] rdata;
  bit err;
  hk_start();
  // HK0 unsigned, both limits, P = 2; HK1 two's complement, P = 1; HK2
  // unsigned, P = 3, no hysteresis; HK3 unsigned, LOW above HIGH.
  hk_config(0, 1, 1'b0, 2000, 6000, 100);
  hk_config(1, 0, 1'b1, -500, 500, 50);
  hk_config(2, 2, 1'b0, 100, 15000, 0);
  hk_config(3, 0, 1'b0, 9000, 8000, 200);
  for (int i = 0; i < 4; i++) hk_band_on[i] = 1'b1;
  hk_band_lo[0] = 1700;
  hk_band_hi[0] = 6300;
  hk_band_lo[1] = -800;
  hk_band_hi[1] = 800;
  hk_band_lo[2] = 0;
  hk_band_hi[2] = 16383;
  hk_band_lo[3] = 7500;
  hk_band_hi[3] = 9500;
  // A limit enabled but for HK2 low; interrupts on the low limits only.
  apb_write(HK_BASE + 16'(HK_LIM_EN), 32'hFB);
  apb_write(HK_BASE + 16'(HK_IRQ_EN), 32'h0F);
  apb_write(HK_BASE + 16'(HK_STOP_EN), 32'h00);
  // An unmapped offset and a write to an RO register answer PSLVERR.
  apb_read_expect(HK_BASE + 16'h014, "unmapped 0x014", rdata);
  apb(1'b1, HK_BASE + 16'(HK_ACTIVE), 32'hFF, rdata, err);
  if (!err) fail("a write to ACTIVE did not answer PSLVERR");
  hk_round_program(12);
  for (int pass = 0; pass < 3; pass++) begin
    spi.command(CMD_RUN);
    // Register traffic while the program runs: clears, reads, enables.
    for (int k = 0; k < 12; k++) begin
      wait_cycles($urandom_range(40));
      case ($urandom_range(
          5
      ))
        0: apb_write(HK_BASE + 16'(HK_ALARM), 32'($urandom_range(255)));
        1: apb_write(hk_input_addr($urandom_range(3), HK_CLEAR), 32'($urandom_range(7)));
        2: apb_write(HK_BASE + 16'(HK_IRQ_EN), 32'($urandom_range(255)));
        3: apb_write(HK_BASE + 16'(HK_LIM_EN), 32'hFB ^ 32'(1 << $urandom_range(7)));
        default: apb_read_expect(hk_input_addr($urandom_range(3), HK_VCOUNT), "VCOUNT", rdata);
      endcase
    end
    apb_write(HK_BASE + 16'(HK_LIM_EN), 32'hFB);
    wait_not_running();
    hk_read_all();
    companion_status(st, sm);
    if (st[0] !== 8'(STATE_DONE))
      fail($sformatf("state %0d after the HK program, DONE expected", st[0]));
    // Flags that the violations have ended can be cleared.
    apb_write(HK_BASE + 16'(HK_ALARM), 32'hFF);
    hk_read_all();
  end
  // The FIFO overflowed in the second pass: dropped records are watched too.
  if (!st[3][FLAG_OVERFLOW]) fail("the FIFO never overflowed: no dropped HK record was watched");
  if (hk_samples != 3 * 48) fail($sformatf("%0d HK samples seen, 144 expected", hk_samples));
  if (hk_onsets < 10 || hk_ends < 5)
    fail($sformatf("only %0d onsets and %0d ends of a violation", hk_onsets, hk_ends));
  if (hk_stops != 0) fail("a stop pulse without STOP_EN");
endtask

// Stop-on-alarm while running (state STOPPED, safe state within two
// cycles of the stop pulse), no stop while the violation stays active,
// the next onset after its end stops again, and a stop pulse while not
// running has no effect.
task automatic scn_hkmon_stop();
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  logic [23:0] words[$];
  int unsigned stops_before;
  hk_start();
  // HK3 high limit 9000, hysteresis 100, P = 3, stop and interrupt on it.
  hk_config(3, 2, 1'b0, 0, 9000, 100);
  apb_write(HK_BASE + 16'(HK_LIM_EN), 32'h80);
  apb_write(HK_BASE + 16'(HK_IRQ_EN), 32'h80);
  apb_write(HK_BASE + 16'(HK_STOP_EN), 32'h80);
  // SEL HK3; LOOP 30: SAMPLE; CAL on; CAL off; HALT. The CAL on after the
  // onset's SAMPLE issues before the stop returns the pins to safe.
  words = '{24'h40000B, 24'hC4001E, 24'h500000, 24'h900003, 24'h900002, 24'hA00000, 24'h900000};
  companion_program(words);
  // Two violations, a sample inside (the run restarts), then three.
  hk_queue[3]  = '{14'd8500, 14'd9500, 14'd9600, 14'd8900, 14'd9500, 14'd9600, 14'd9700};
  stops_before = hk_stops;
  spi.command(CMD_RUN);
  wait_not_running();
  if (hk_stops != stops_before + 1)
    fail($sformatf("%0d stop pulses, one expected", hk_stops - stops_before));
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_STOPPED))
    fail($sformatf("state %0d after the stop, STOPPED expected", st[0]));
  if (sm[7:5] !== 3'(STATE_STOPPED)) fail("summary state not STOPPED after the stop");
  if (st[1] !== 8'd0) fail("error code recorded by the stop");
  if (!hk_alarm || !hk_irq) fail("alarm or interrupt low after the onset");
  hk_read_all();
  // Still violating: a new run is not stopped and ends at HALT.
  hk_queue[3]  = '{14'd9700};
  stops_before = hk_stops;
  companion_run();
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_DONE))
    fail($sformatf("state %0d, DONE expected while still active", st[0]));
  if (hk_stops != stops_before) fail("a stop pulse while the violation stayed active");
  // The clear of an active flag keeps it.
  apb_write(HK_BASE + 16'(HK_ALARM), 32'h80);
  if (!hk_alarm) fail("the flag of an active violation was cleared");
  // Back inside by the hysteresis, then three violations: stopped again.
  hk_queue[3] = '{14'd8950, 14'd8900, 14'd9100, 14'd9100, 14'd9100, 14'd8000};
  spi.command(CMD_RUN);
  wait_not_running();
  if (hk_stops != stops_before + 1) fail("no stop at the onset after the violation ended");
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_STOPPED)) fail($sformatf("state %0d, STOPPED expected", st[0]));
  hk_read_all();
  // A stop pulse while not running: SEL HK3; SAMPLE; HALT with P = 1. The
  // pulse falls in the cycle after HALT's issue edge: state DONE.
  hk_config(3, 0, 1'b0, 0, 9000, 100);
  words = '{24'h40000B, 24'h500000, 24'h900000};
  companion_program(words);
  hk_queue[3] = '{14'd100};
  companion_run();
  hk_queue[3]  = '{14'd9999};
  stops_before = hk_stops;
  companion_run();
  if (hk_stops != stops_before + 1) fail("no stop pulse for the onset after HALT");
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_DONE)) fail($sformatf("state %0d after a stop while not running", st[0]));
  hk_read_all();
endtask

// Safe state within two cycles of every stop pulse (HK monitor page,
// section 8): the pins are safe on the edge after the pulse's cycle.
always @(negedge clk) begin
  #(REF_DELAY);
  if (hk_ref_on && rst_n && hk_stops != 0 && cycle == hk_stop_cycle + 1) begin
    if (!pins_safe(dut_pins())) fail("pins not safe on the edge after the stop pulse");
    if (running) fail("running_o high on the edge after the stop pulse");
  end
end

task automatic run_hkmon(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO hkmon_limits");
    $display("SCENARIO hkmon_stop");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "hkmon_limits": scn_hkmon_limits();
    "hkmon_stop": scn_hkmon_stop();
    default: found = 1'b0;
  endcase
endtask
