// Shared testbench package: the C reference model's DPI-C entries and packed
// pin layout, the per-cycle comparison of the sequencer pins and pushes, and
// an SPI host (frames, bytes, timing) with program, status and wait helpers.
package tb_bench_pkg;
  import elver_pkg::*;

  // ------------------------------------------------ reference model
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
  import "DPI-C" function void elver_model_set_hooks(
    input int ext_stop,
    input int tload,
    input int tload_coarse,
    input int tload_fine,
    input int mem_test
  );
  import "DPI-C" function int elver_model_tx_byte();
  import "DPI-C" function int elver_model_push(
    output int tag,
    output int payload,
    output int pair
  );
  import "DPI-C" function int elver_model_state();
  import "DPI-C" function int elver_model_err_code();
  import "DPI-C" function int elver_model_err_pc();
  import "DPI-C" function int elver_model_fifo_level();
  import "DPI-C" function int elver_model_flags();
  import "DPI-C" function int elver_model_coarse();
  import "DPI-C" function int elver_model_fine();
  import "DPI-C" function int elver_model_presc();
  import "DPI-C" function int elver_model_host_load();

  // Packed pin layout of the model (tests/model/elver_model.h).
  localparam int unsigned NUM_PINS = 22;
  localparam int unsigned PIN_OEB_HK = 8;
  localparam int unsigned PIN_HK_SEL = 9;
  localparam int unsigned PIN_SMPCLK = 11;
  localparam int unsigned PIN_DAC_SDO = 12;
  localparam int unsigned PIN_DAC_SCK = 13;
  localparam int unsigned PIN_DAC_SYNC_N = 14;
  localparam int unsigned PIN_CAL_EN = 15;
  localparam int unsigned PIN_MISO = 16;
  localparam int unsigned PIN_MISO_OE = 17;
  localparam int unsigned PIN_RUNNING = 18;
  localparam int unsigned PIN_ERROR = 19;
  localparam int unsigned PIN_FAIL = 20;
  localparam int unsigned PIN_CAP_AVAIL = 21;
  typedef logic [NUM_PINS-1:0] pins_t;

  localparam pins_t MASK_OE = 22'h0001FF;
  localparam pins_t MASK_HK_SEL = 22'h000600;
  localparam pins_t MASK_FRONT = 22'h00FFFF;
  localparam pins_t MASK_SPI = 22'h030000;
  // Safe state: every OE high, sample clock low, SYNC high, SCK and SDO low,
  // CAL_EN low (HK_SEL keeps its value).
  localparam pins_t SAFE_MASK = 22'h00F9FF;
  localparam pins_t SAFE_VALUE = 22'h0041FF;

  // Run states of the status register (sequencer specification, section 7).
  localparam int unsigned STATE_IDLE = 0;
  localparam int unsigned STATE_RUNNING = 1;
  localparam int unsigned STATE_DONE = 2;
  localparam int unsigned STATE_ERROR = 3;
  localparam int unsigned STATE_ABORTED = 4;
  localparam int unsigned STATE_STOPPED = 5;

  // The sequencer pins of a top, in the model's packed order.
  function automatic pins_t pack_pins(logic [7:0] oeb_ch, logic oeb_hk, logic [1:0] hk_sel,
                                      logic smpclk, logic dac_sdo, logic dac_sck, logic dac_sync_n,
                                      logic dac_cal_en, logic miso, logic miso_oe, logic running,
                                      logic error_pin, logic fail_pin, logic cap_avail);
    return {
      cap_avail,
      fail_pin,
      error_pin,
      running,
      miso_oe,
      miso,
      dac_cal_en,
      dac_sync_n,
      dac_sck,
      dac_sdo,
      smpclk,
      hk_sel,
      oeb_hk,
      oeb_ch
    };
  endfunction

  function automatic string pin_name(int unsigned index);
    /* verilator no_inline_task */
    if (index < PIN_OEB_HK) return $sformatf("adc_oeb_ch_no[%0d]", index);
    case (index)
      PIN_OEB_HK: return "adc_oeb_hk_no";
      PIN_HK_SEL: return "adc_hk_sel_o[0]";
      PIN_HK_SEL + 1: return "adc_hk_sel_o[1]";
      PIN_SMPCLK: return "adc_smpclk_o";
      PIN_DAC_SDO: return "dac_sdo_o";
      PIN_DAC_SCK: return "dac_sck_o";
      PIN_DAC_SYNC_N: return "dac_sync_no";
      PIN_CAL_EN: return "dac_cal_en_o";
      PIN_MISO: return "spi_miso_o";
      PIN_MISO_OE: return "spi_miso_oe_o";
      PIN_RUNNING: return "running_o";
      PIN_ERROR: return "error_o";
      PIN_FAIL: return "fail_o";
      PIN_CAP_AVAIL: return "cap_avail_o";
      default: return "?";
    endcase
  endfunction

  function automatic bit pins_safe(pins_t pins);
    return (pins & SAFE_MASK) == SAFE_VALUE;
  endfunction

  // ------------------------------------------- per-cycle comparison
  // The first pin of mask that differs (X or Z included), -1 when none.
  function automatic int first_pin_mismatch(pins_t actual, pins_t expected, pins_t mask);
    for (int unsigned i = 0; i < NUM_PINS; i++) begin
      if (mask[i] && actual[i] !== expected[i]) return int'(i);
    end
    return -1;
  endfunction

  // The pins of one cycle against the model: "" when equal, else the report
  // of the first differing pin.
  function automatic string compare_pins(longint unsigned cycle, pins_t actual, pins_t expected,
                                         pins_t mask);
    int index;
    index = first_pin_mismatch(actual, expected, mask);
    if (index < 0) return "";
    return $sformatf(
        "cycle %0d pin %s expected %0b actual %0b",
        cycle,
        pin_name(
            index
        ),
        expected[index],
        actual[index]
    );
  endfunction

  // The capture push of one cycle (elver_push_if: push, tag, payload, pair
  // first and second) against elver_model_push: "" when equal.
  function automatic string compare_push(longint unsigned cycle, logic push, logic [3:0] tag,
                                         logic [31:0] payload, logic pair_first, logic pair_second,
                                         int exp_push, int exp_tag, int exp_payload, int exp_pair);
    int act_pair;
    act_pair = pair_first ? 1 : (pair_second ? 2 : 0);
    if (push !== (exp_push != 0)) begin
      return $sformatf("cycle %0d push expected %0d actual %0b", cycle, exp_push != 0, push);
    end
    if (exp_push != 0 && (tag !== exp_tag[3:0] || payload !== exp_payload[31:0]
        || act_pair != exp_pair)) begin
      return $sformatf(
          "cycle %0d push record expected tag %0d payload 0x%08h pair %0d actual tag %0d payload 0x%08h pair %0d",
          cycle,
          exp_tag,
          exp_payload,
          exp_pair,
          tag,
          payload,
          act_pair
      );
    end
    return "";
  endfunction

  // ------------------------------------------------------ SPI host
  // Mode 0, MSB first, both sides sample at the SCK rise. Three timings:
  //  SPI_OFFGRID: SCK period and phase in ns; every pin change at least
  //    edge_guard from a rising clock edge (half periods only grow), so the
  //    design and the model sample the same values;
  //  SPI_GRID: whole core cycles on the falling clock edge (CS setup 4, SCK
  //    low 2 and high 2, CS hold 2, CS high 4);
  //  SPI_RANDOM: random margins above the specification's minimums, each
  //    change clear of a rising edge; a frame's CS_n edges can be put into
  //    given core cycles.
  localparam int SPI_OFFGRID = 0;
  localparam int SPI_GRID = 1;
  localparam int SPI_RANDOM = 2;
  localparam int unsigned SPI_MAX_BYTES = 8192;

  class tb_spi_host;
    virtual tb_spi_if vif;
    int timing;
    // Clock of the bench: period and time of the first rising edge.
    time clk_period;
    time first_edge;
    // SPI_OFFGRID knobs.
    time edge_guard;
    real period_ns;
    real phase_ns;
    time cs_setup;
    time cs_hold;
    time cs_high;
    // SPI_RANDOM: margin kept from a rising edge, and its search step.
    time edge_margin;
    time margin_step;
    time last_cs_rise;
    // One frame: bytes to send, bytes received, time of each byte's first
    // SCK rise, complete or partial bytes received.
    byte unsigned tx_buf[SPI_MAX_BYTES];
    byte unsigned rx_buf[SPI_MAX_BYTES];
    time byte_first_rise[SPI_MAX_BYTES];
    int rx_len;
    // Log line of the last frame started.
    string frame_note;

    function new(virtual tb_spi_if vif, int timing, time clk_period, time first_edge);
      this.vif = vif;
      this.timing = timing;
      this.clk_period = clk_period;
      this.first_edge = first_edge;
      edge_guard = 2000;
      cs_setup = 5 * clk_period;
      cs_hold = 2 * clk_period;
      cs_high = 6 * clk_period;
      edge_margin = 1500;
      margin_step = 700;
      last_cs_rise = 0;
      rx_len = 0;
      set_default_rate();
    endfunction

    // SCK = clk/4 (12.288 MHz), no phase offset.
    function void set_default_rate();
      period_ns = 81.380;
      phase_ns  = 0.0;
    endfunction

    // The first time at or after t at least edge_guard from every rising
    // edge of the clock.
    function time offgrid(time t);
      time phase;
      phase = (t + clk_period - first_edge) % clk_period;
      if (phase < edge_guard) return t + (edge_guard - phase);
      if (phase > clk_period - edge_guard) return t + (clk_period - phase) + edge_guard;
      return t;
    endfunction

    task wait_until(time t);
      if (t > $time) #(t - $time);
    endtask

    // Waits at least wait_time, then on until clear of a rising edge.
    task wait_clear(time wait_time);
      time phase;
      if (wait_time > 0) #(wait_time);
      forever begin
        phase = ($time + clk_period - first_edge) % clk_period;
        if (phase >= edge_margin && phase <= clk_period - edge_margin) break;
        #(margin_step);
      end
    endtask

    function time random_upto(time most);
      return time'($urandom_range(32'(most)));
    endfunction

    // Notes for the bench: the frame's log line, and the reference instant
    // at the rise of the command byte's last bit.
    function void note_frame(int nbits);
      frame_note = $sformatf("frame 0x%02h, %0d bits", tx_buf[0], nbits);
      vif.frame_count++;
    endfunction

    function void note_cmd_rise();
      vif.cmd_byte = tx_buf[0];
      vif.cmd_rise_count++;
    endfunction

    // One CS_n-low frame of nbits bits of tx_buf (it may stop inside a
    // byte). fall_at, rise_at (SPI_RANDOM only): CS_n falls or rises in that
    // core cycle (0: free); missed is set when the cycle had already passed.
    task frame_bits(int nbits, int unsigned fall_at = 0, int unsigned rise_at = 0,
                    output bit missed);
      missed = 1'b0;
      case (timing)
        SPI_GRID: frame_grid(nbits);
        SPI_RANDOM: frame_random(nbits, fall_at, rise_at, missed);
        default: frame_offgrid(nbits);
      endcase
      rx_len = (nbits + 7) / 8;
    endtask

    task frame_offgrid(int nbits);
      time half;
      time rise_t;
      int  byte_index;
      int  bit_index;
      half   = time'(period_ns * 500.0);
      rise_t = $time;
      if (rise_t < last_cs_rise + cs_high) rise_t = last_cs_rise + cs_high;
      rise_t = offgrid(rise_t + time'(phase_ns * 1000.0));
      wait_until(rise_t);
      note_frame(nbits);
      vif.mosi = tx_buf[0][7];
      vif.cs_n = 1'b0;
      rise_t   = offgrid($time + ((half > cs_setup) ? half : cs_setup));
      for (int b = 0; b < nbits; b++) begin
        byte_index = b / 8;
        bit_index  = 7 - (b % 8);
        wait_until(rise_t);
        rx_buf[byte_index][bit_index] = vif.miso;
        vif.sck = 1'b1;
        if (bit_index == 7) byte_first_rise[byte_index] = $time;
        if (byte_index == 0 && bit_index == 0) note_cmd_rise();
        wait_until(offgrid($time + half));
        vif.sck = 1'b0;
        if (b + 1 < nbits) vif.mosi = tx_buf[(b+1)/8][7-((b+1)%8)];
        rise_t = offgrid($time + half);
      end
      wait_until(offgrid($time + ((half > cs_hold) ? half : cs_hold)));
      vif.cs_n = 1'b1;
      vif.mosi = 1'b0;
      last_cs_rise = $time;
    endtask

    task frame_grid(int nbits);
      int byte_index;
      int bit_index;
      @(negedge vif.clk);
      note_frame(nbits);
      vif.cs_n = 1'b0;
      repeat (4) @(negedge vif.clk);
      for (int b = 0; b < nbits; b++) begin
        byte_index = b / 8;
        bit_index  = 7 - (b % 8);
        vif.mosi   = tx_buf[byte_index][bit_index];
        repeat (2) @(negedge vif.clk);
        rx_buf[byte_index][bit_index] = vif.miso;
        vif.sck = 1'b1;
        if (bit_index == 7) byte_first_rise[byte_index] = $time;
        if (byte_index == 0 && bit_index == 0) note_cmd_rise();
        repeat (2) @(negedge vif.clk);
        vif.sck = 1'b0;
      end
      repeat (2) @(negedge vif.clk);
      vif.cs_n = 1'b1;
      vif.mosi = 1'b0;
      last_cs_rise = $time;
      repeat (4) @(negedge vif.clk);
    endtask

    task frame_random(int nbits, int unsigned fall_at, int unsigned rise_at, output bit missed);
      int byte_index;
      int bit_index;
      missed = 1'b0;
      if (fall_at != 0) begin
        if (vif.cycle >= fall_at) missed = 1'b1;
        wait (vif.cycle >= fall_at);
        #(clk_period / 4 + random_upto(clk_period / 2));
      end else begin
        wait_clear(random_upto(2 * clk_period));
      end
      note_frame(nbits);
      vif.cs_n = 1'b0;
      wait_clear(4 * clk_period + random_upto(2 * clk_period));
      for (int b = 0; b < nbits; b++) begin
        byte_index = b / 8;
        bit_index  = 7 - (b % 8);
        vif.mosi   = tx_buf[byte_index][bit_index];
        wait_clear(clk_period + random_upto(clk_period));
        rx_buf[byte_index][bit_index] = vif.miso;
        vif.sck = 1'b1;
        if (bit_index == 7) byte_first_rise[byte_index] = $time;
        if (byte_index == 0 && bit_index == 0) note_cmd_rise();
        wait_clear(2 * clk_period + random_upto(clk_period));
        vif.sck = 1'b0;
        wait_clear(clk_period + random_upto(clk_period));
      end
      if (rise_at != 0) begin
        if (vif.cycle >= rise_at) missed = 1'b1;
        wait (vif.cycle >= rise_at);
        #(clk_period / 4 + random_upto(clk_period / 2));
      end
      vif.cs_n = 1'b1;
      vif.mosi = 1'b0;
      last_cs_rise = $time;
      wait_clear(4 * clk_period + random_upto(2 * clk_period));
    endtask

    // A frame of whole bytes; rx gets the MISO bytes.
    task frame(input byte unsigned tx[$], output byte unsigned rx[$],
               input int unsigned fall_at = 0, input int unsigned rise_at = 0);
      bit missed;
      foreach (tx[i]) tx_buf[i] = tx[i];
      frame_bits(8 * tx.size(), fall_at, rise_at, missed);
      if (missed) $error("tb_spi_host: a CS_n edge could not be put in its cycle");
      rx.delete();
      for (int i = 0; i < tx.size(); i++) rx.push_back(rx_buf[i]);
    endtask

    // ------------------------------------------------- host helpers
    task command(byte unsigned code);
      byte unsigned rx[$];
      frame('{code}, rx);
    endtask

    task write_word(int unsigned addr, logic [23:0] word);
      byte unsigned rx[$];
      frame('{CMD_WRITE_WORD, 8'(addr), word[23:16], word[15:8], word[7:0]}, rx);
    endtask

    task load_program(logic [23:0] words[$]);
      foreach (words[i]) write_word(i, words[i]);
    endtask

    task read_word(int unsigned addr, output logic [23:0] word);
      byte unsigned rx[$];
      frame('{CMD_READ_WORD, 8'(addr), 8'h00, 8'h00, 8'h00, 8'h00}, rx);
      word = {rx[3], rx[4], rx[5]};
    endtask

    // READ_STATUS: status bytes 0..9 and the summary byte.
    task read_status(output byte unsigned status[STATUS_BYTES], output byte unsigned summary);
      byte unsigned tx[$];
      byte unsigned rx[$];
      tx.push_back(CMD_READ_STATUS);
      repeat (1 + STATUS_BYTES) tx.push_back(8'h00);
      frame(tx, rx);
      summary = rx[0];
      for (int i = 0; i < STATUS_BYTES; i++) status[i] = rx[2+i];
    endtask

    // STREAM of count records: records[k] is record k as sent (40 bits).
    task stream(int unsigned count, output logic [39:0] records[$]);
      byte unsigned tx[$];
      byte unsigned rx[$];
      tx.push_back(CMD_STREAM);
      for (int i = 0; i < int'(1 + 5 * count); i++) tx.push_back(8'h00);
      frame(tx, rx);
      records.delete();
      for (int r = 0; r < int'(count); r++) begin
        logic [39:0] rec;
        for (int k = 0; k < 5; k++) rec = {rec[31:0], rx[2+5*r+k]};
        records.push_back(rec);
      end
    endtask

    // Until the bench's running pin (tb_spi_if.running) is low, at most
    // max_cycles; stopped is 0 on the limit.
    task wait_not_running(int unsigned max_cycles, output bit stopped);
      int unsigned guard;
      guard = 0;
      while (vif.running === 1'b1 && guard < max_cycles) begin
        @(negedge vif.clk);
        guard++;
      end
      stopped = vif.running !== 1'b1;
    endtask
  endclass
endpackage
