// Cycle reference of the housekeeping limit monitor, written from the HK
// monitor page: record decode, the eight limits (violation, hysteresis,
// persistence run, ACTIVE, counters), sticky ALARM, LAST and peak hold,
// the register map with its access rules, and the three output flops.
package tb_hkmon_ref;

  localparam int unsigned HK_INPUTS = 4;
  localparam int unsigned LIMITS = 2 * HK_INPUTS;
  localparam logic [3:0] TAG_HK0 = 4'd8;
  localparam int unsigned SAMPLE_MASK = 16'h3FFF;
  localparam int unsigned SAMPLE_SPAN = 16384;
  localparam int unsigned SIGN_BIT = 8192;
  localparam int unsigned COUNT_MAX = 16'hFFFF;

  // Register offsets and fields (section 5).
  localparam logic [11:0] REG_ALARM = 12'h000;
  localparam logic [11:0] REG_ACTIVE = 12'h004;
  localparam logic [11:0] REG_LIM_EN = 12'h008;
  localparam logic [11:0] REG_IRQ_EN = 12'h00C;
  localparam logic [11:0] REG_STOP_EN = 12'h010;
  localparam logic [11:0] INPUT_BASE = 12'h100;
  localparam logic [11:0] INPUT_STRIDE = 12'h020;
  localparam logic [11:0] INPUT_END = 12'h180;
  localparam logic [11:0] OFS_CFG = 12'h00;
  localparam logic [11:0] OFS_LOW = 12'h04;
  localparam logic [11:0] OFS_HIGH = 12'h08;
  localparam logic [11:0] OFS_HYST = 12'h0C;
  localparam logic [11:0] OFS_LAST = 12'h10;
  localparam logic [11:0] OFS_PEAK = 12'h14;
  localparam logic [11:0] OFS_VCOUNT = 12'h18;
  localparam logic [11:0] OFS_CLEAR = 12'h1C;
  localparam int unsigned CLEAR_LO = 0;
  localparam int unsigned CLEAR_HI = 1;
  localparam int unsigned CLEAR_PEAK = 2;
  localparam int unsigned CFG_SIGNED_BIT = 8;
  localparam logic [13:0] HIGH_RESET = 14'h3FFF;

  // Limit index b: low limit of HKi at bit i, high limit at bit 4 + i.
  function automatic int unsigned limit_index(int unsigned input_idx, bit is_high);
    return is_high ? HK_INPUTS + input_idx : input_idx;
  endfunction

  // A 14-bit code read in a format: unsigned 0..16383 or two's complement.
  function automatic int value_of(logic [13:0] code, bit is_signed);
    if (is_signed && code[13]) return int'(code) - int'(SAMPLE_SPAN);
    return int'(code);
  endfunction

  class hkmon_model;
    // Registers of the current cycle.
    logic [7:0] alarm, active, lim_en, irq_en, stop_en;
    logic [3:0] persist[HK_INPUTS];
    bit is_signed[HK_INPUTS];
    logic [13:0] low[HK_INPUTS], high[HK_INPUTS], hyst[HK_INPUTS];
    logic [13:0] last[HK_INPUTS], peak_min[HK_INPUTS], peak_max[HK_INPUTS];
    bit peak_valid[HK_INPUTS];
    int unsigned run[LIMITS];
    int unsigned count[LIMITS];
    // Output flops of the current cycle.
    bit alarm_o, irq_o, stop_o;
    // Events of the last edge, for the bench's bookkeeping.
    logic [7:0] ev_onset, ev_violate, ev_end, ev_short, ev_w1c_kept;
    bit ev_peak_clear_sample, ev_count_clear_sample, ev_saturated;
    // STOP_EN of the cycle before the last edge, the one its onsets use.
    logic [7:0] stop_en_prev;

    function new();
      reset();
    endfunction

    function void reset();
      alarm   = '0;
      active  = '0;
      lim_en  = '0;
      irq_en  = '0;
      stop_en = '0;
      for (int i = 0; i < HK_INPUTS; i++) begin
        persist[i] = '0;
        is_signed[i] = 1'b0;
        low[i] = '0;
        high[i] = HIGH_RESET;
        hyst[i] = '0;
        last[i] = '0;
        peak_min[i] = '0;
        peak_max[i] = '0;
        peak_valid[i] = 1'b0;
      end
      for (int b = 0; b < LIMITS; b++) begin
        run[b]   = 0;
        count[b] = 0;
      end
      alarm_o = 1'b0;
      irq_o   = 1'b0;
      stop_o  = 1'b0;
      clear_events();
    endfunction

    function void clear_events();
      ev_onset = '0;
      ev_violate = '0;
      ev_end = '0;
      ev_short = '0;
      ev_w1c_kept = '0;
      ev_peak_clear_sample = 1'b0;
      ev_count_clear_sample = 1'b0;
      ev_saturated = 1'b0;
      stop_en_prev = '0;
    endfunction

    // Address decode (section 5): PSLVERR for an unmapped offset and for a
    // write to an RO register. Read value of the current cycle.
    function void access (bit write, logic [11:0] addr, output logic [31:0] rdata, output bit err);
      logic [11:0] offset;
      int unsigned idx;
      logic [11:0] reg_ofs;
      offset = {addr[11:2], 2'b00};
      rdata = '0;
      err = 1'b0;
      if (offset >= INPUT_BASE && offset < INPUT_END) begin
        idx = (offset - INPUT_BASE) / INPUT_STRIDE;
        reg_ofs = (offset - INPUT_BASE) % INPUT_STRIDE;
        case (reg_ofs)
          OFS_CFG:   rdata = {23'b0, is_signed[idx], 4'b0, persist[idx]};
          OFS_LOW:   rdata = {18'b0, low[idx]};
          OFS_HIGH:  rdata = {18'b0, high[idx]};
          OFS_HYST:  rdata = {18'b0, hyst[idx]};
          OFS_LAST: begin
            rdata = {18'b0, last[idx]};
            err   = write;
          end
          OFS_PEAK: begin
            rdata = {peak_valid[idx], 1'b0, peak_max[idx], 2'b0, peak_min[idx]};
            err   = write;
          end
          OFS_VCOUNT: begin
            rdata = {16'(count[limit_index(idx, 1'b1)]), 16'(count[limit_index(idx, 1'b0)])};
            err   = write;
          end
          OFS_CLEAR: rdata = '0;
          default:   err = 1'b1;
        endcase
      end else begin
        case (offset)
          REG_ALARM: rdata = {24'b0, alarm};
          REG_ACTIVE: begin
            rdata = {24'b0, active};
            err   = write;
          end
          REG_LIM_EN: rdata = {24'b0, lim_en};
          REG_IRQ_EN: rdata = {24'b0, irq_en};
          REG_STOP_EN: rdata = {24'b0, stop_en};
          default: err = 1'b1;
        endcase
      end
    endfunction

    // One clock edge from the inputs of the cycle before it. wr_valid is a
    // write whose access phase is that cycle and that did not fail.
    function void edge_step(bit rst_n, bit push, bit pair_first, bit pair_second, logic [3:0] tag,
                            logic [31:0] payload, bit wr_valid, logic [11:0] wr_addr,
                            logic [31:0] wr_data);
      bit hk_record;
      int unsigned hk_idx;
      logic [13:0] sample;
      logic [11:0] offset;
      logic [7:0] w1c_mask, alarm_set, active_next, onset;
      int unsigned run_next[LIMITS];
      int unsigned count_next[LIMITS];
      bit clear_cnt[LIMITS];
      bit clear_peak[HK_INPUTS];
      bit wr_input;
      int unsigned wr_idx;
      logic [11:0] wr_ofs;
      clear_events();
      if (!rst_n) begin
        reset();
        return;
      end
      // Record decode (section 4).
      hk_record = push && !pair_first && !pair_second && tag >= TAG_HK0
          && tag < TAG_HK0 + 4'(HK_INPUTS);
      hk_idx = hk_record ? tag - TAG_HK0 : 0;
      sample = payload[13:0];
      // The write of this cycle: its clears act in this cycle, its RW
      // values apply from the next.
      offset = {wr_addr[11:2], 2'b00};
      w1c_mask = '0;
      wr_input = wr_valid && offset >= INPUT_BASE && offset < INPUT_END;
      wr_idx = wr_input ? (offset - INPUT_BASE) / INPUT_STRIDE : 0;
      wr_ofs = wr_input ? (offset - INPUT_BASE) % INPUT_STRIDE : '0;
      for (int i = 0; i < HK_INPUTS; i++) clear_peak[i] = 1'b0;
      for (int b = 0; b < LIMITS; b++) clear_cnt[b] = 1'b0;
      if (wr_valid && offset == REG_ALARM) w1c_mask = wr_data[7:0];
      if (wr_input && wr_ofs == OFS_CLEAR) begin
        clear_cnt[limit_index(wr_idx, 1'b0)] = wr_data[CLEAR_LO];
        clear_cnt[limit_index(wr_idx, 1'b1)] = wr_data[CLEAR_HI];
        clear_peak[wr_idx] = wr_data[CLEAR_PEAK];
      end

      // The eight limits (section 6, "State per limit").
      onset = '0;
      alarm_set = '0;
      active_next = active;
      for (int b = 0; b < LIMITS; b++) begin
        int unsigned in_idx;
        bit is_high;
        bit sgn;
        int sample_value, lim, band;
        bit violates, back_inside, mine;
        int unsigned persist_count;
        in_idx = b % HK_INPUTS;
        is_high = b >= HK_INPUTS;
        sgn = is_signed[in_idx];
        sample_value = value_of(sample, sgn);
        lim = value_of(is_high ? high[in_idx] : low[in_idx], sgn);
        band = int'(hyst[in_idx]);
        violates = is_high ? (sample_value > lim) : (sample_value < lim);
        back_inside = is_high ? (sample_value <= lim - band) : (sample_value >= lim + band);
        mine = hk_record && hk_idx == in_idx;
        persist_count = persist[in_idx] + 1;
        run_next[b] = run[b];
        count_next[b] = clear_cnt[b] ? 0 : count[b];
        if (!lim_en[b]) begin
          run_next[b] = 0;
          active_next[b] = 1'b0;
        end else if (mine) begin
          if (violates) begin
            ev_violate[b] = 1'b1;
            if (count_next[b] < COUNT_MAX) count_next[b]++;
            else ev_saturated = 1'b1;
            if (clear_cnt[b]) ev_count_clear_sample = 1'b1;
          end
          if (!active[b]) begin
            if (violates) begin
              if (run[b] + 1 >= persist_count) begin
                onset[b] = 1'b1;
                active_next[b] = 1'b1;
                run_next[b] = 0;
              end else begin
                run_next[b] = run[b] + 1;
              end
            end else begin
              if (run[b] + 1 == persist_count && persist_count > 1) ev_short[b] = 1'b1;
              run_next[b] = 0;
            end
          end else if (back_inside) begin
            active_next[b] = 1'b0;
            ev_end[b] = 1'b1;
          end
        end
        alarm_set[b] = onset[b] || (active[b] && lim_en[b]);
      end
      ev_onset = onset;
      ev_w1c_kept = w1c_mask & alarm_set & alarm;

      // LAST and peak hold (section 6), in the format of this cycle.
      for (int i = 0; i < HK_INPUTS; i++) begin
        if (clear_peak[i]) begin
          peak_valid[i] = 1'b0;
          peak_min[i]   = '0;
          peak_max[i]   = '0;
        end
        if (hk_record && hk_idx == i) begin
          if (clear_peak[i]) ev_peak_clear_sample = 1'b1;
          last[i] = sample;
          if (!peak_valid[i]) begin
            peak_min[i]   = sample;
            peak_max[i]   = sample;
            peak_valid[i] = 1'b1;
          end else begin
            if (value_of(sample, is_signed[i]) < value_of(peak_min[i], is_signed[i]))
              peak_min[i] = sample;
            if (value_of(sample, is_signed[i]) > value_of(peak_max[i], is_signed[i]))
              peak_max[i] = sample;
          end
        end
      end

      // stop_o uses STOP_EN of this cycle (section 7).
      stop_en_prev = stop_en;
      stop_o = |(onset & stop_en);
      alarm = (alarm & ~w1c_mask) | alarm_set;
      active = active_next;
      for (int b = 0; b < LIMITS; b++) begin
        run[b]   = run_next[b];
        count[b] = count_next[b];
      end

      // RW values from this edge.
      if (wr_valid) begin
        case (offset)
          REG_LIM_EN:  lim_en = wr_data[7:0];
          REG_IRQ_EN:  irq_en = wr_data[7:0];
          REG_STOP_EN: stop_en = wr_data[7:0];
          default:     ;
        endcase
        if (wr_input) begin
          case (wr_ofs)
            OFS_CFG: begin
              persist[wr_idx]   = wr_data[3:0];
              is_signed[wr_idx] = wr_data[CFG_SIGNED_BIT];
            end
            OFS_LOW:  low[wr_idx] = wr_data[13:0];
            OFS_HIGH: high[wr_idx] = wr_data[13:0];
            OFS_HYST: hyst[wr_idx] = wr_data[13:0];
            default:  ;
          endcase
        end
      end
      // alarm_o and irq_o follow the registers of the new cycle.
      alarm_o = |(alarm & lim_en);
      irq_o   = |(alarm & irq_en);
    endfunction
  endclass

endpackage
