// HK limit monitor register block: AMBA 3 APB slave with zero wait states
// (PREADY, PRDATA and PSLVERR from flops), limit configuration, sticky alarm
// flags with write-one-to-clear, and the alarm, interrupt and stop outputs.
module elver_hkmon_regs
  import elver_pkg::*;
  import elver_hkmon_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
           elver_hkmon_cfg_if.regs              cfg,
    input  logic                                apb_psel_i,
    input  logic                                apb_penable_i,
    input  logic                                apb_pwrite_i,
    input  logic                   [APB_AW-1:0] apb_paddr_i,
    input  logic                   [WORD_W-1:0] apb_pwdata_i,
    output logic                   [WORD_W-1:0] apb_prdata_o,
    output logic                                apb_pready_o,
    output logic                                apb_pslverr_o,
    output logic                                alarm_o,
    output logic                                irq_o,
    output logic                                stop_o
);

  logic [     LIMITS-1:0]                alarm_q;
  logic [     LIMITS-1:0]                lim_en_q;
  logic [     LIMITS-1:0]                irq_en_q;
  logic [     LIMITS-1:0]                stop_en_q;
  logic [  HK_INPUTS-1:0][PERSIST_W-1:0] persist_q;
  logic [  HK_INPUTS-1:0]                signed_q;
  logic [  HK_INPUTS-1:0][ SAMPLE_W-1:0] low_q;
  logic [  HK_INPUTS-1:0][ SAMPLE_W-1:0] high_q;
  logic [  HK_INPUTS-1:0][ SAMPLE_W-1:0] hyst_q;
  logic                                  pready_q;
  logic                                  pslverr_q;
  logic [     WORD_W-1:0]                prdata_q;
  logic                                  alarm_pin_q;
  logic                                  irq_q;
  logic                                  stop_q;

  logic [     REG_AW-1:0]                reg_addr;
  logic                                  in_block;
  logic [ HK_INPUT_W-1:0]                in_sel;
  logic [   IN_REG_W-1:0]                in_reg;
  logic                                  setup;
  logic                                  write_fire;
  logic                                  mapped;
  logic                                  read_only;
  logic                                  access_err;
  logic [     WORD_W-1:0]                read_value;
  logic [     LIMITS-1:0]                alarm_clear;
  logic [     LIMITS-1:0]                alarm_set;
  logic [     LIMITS-1:0]                alarm_next;
  logic [     LIMITS-1:0]                lim_en_next;
  logic [     LIMITS-1:0]                irq_en_next;
  logic [  HK_INPUTS-1:0]                clear_write;
  logic [LIMIT_IDX_W-1:0]                lo_limit;
  logic [LIMIT_IDX_W-1:0]                hi_limit;
  // Byte lane bits: transfers are whole words.
  logic [            1:0]                unused_byte_lane;

  assign reg_addr = apb_paddr_i[APB_AW-1:2];
  assign unused_byte_lane = apb_paddr_i[1:0];
  assign in_block = reg_addr[REG_AW-1-:IN_PREFIX_W] == INPUT_PREFIX;
  assign in_sel = reg_addr[IN_REG_W+:HK_INPUT_W];
  assign in_reg = reg_addr[IN_REG_W-1:0];
  assign lo_limit = LIMIT_IDX_W'(LIMIT_LO * HK_INPUTS) + LIMIT_IDX_W'(in_sel);
  assign hi_limit = LIMIT_IDX_W'(LIMIT_HI * HK_INPUTS) + LIMIT_IDX_W'(in_sel);
  assign setup = apb_psel_i && !apb_penable_i;
  // Errors are decided in the setup phase and registered with PSLVERR, so
  // the access phase only carries out what was accepted.
  assign write_fire = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i && !pslverr_q;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    if (in_block) begin
      read_only = (in_reg == IN_LAST) || (in_reg == IN_PEAK) || (in_reg == IN_VCOUNT);
    end else begin
      unique case (reg_addr)
        REG_ALARM, REG_LIM_EN, REG_IRQ_EN, REG_STOP_EN: begin
        end
        REG_ACTIVE: read_only = 1'b1;
        default:    mapped = 1'b0;
      endcase
    end
  end

  assign access_err = !mapped || (apb_pwrite_i && read_only);

  always_comb begin
    read_value = '0;
    if (in_block) begin
      unique case (in_reg)
        IN_CFG: begin
          read_value[PERSIST_W-1:0] = persist_q[in_sel];
          read_value[CFG_SIGNED]    = signed_q[in_sel];
        end
        IN_LOW:  read_value[SAMPLE_W-1:0] = low_q[in_sel];
        IN_HIGH: read_value[SAMPLE_W-1:0] = high_q[in_sel];
        IN_HYST: read_value[SAMPLE_W-1:0] = hyst_q[in_sel];
        IN_LAST: read_value[SAMPLE_W-1:0] = cfg.last[in_sel];
        IN_PEAK: begin
          read_value[SAMPLE_W-1:0]           = cfg.peak_min[in_sel];
          read_value[PEAK_MAX_LSB+:SAMPLE_W] = cfg.peak_max[in_sel];
          read_value[PEAK_VALID]             = cfg.peak_valid[in_sel];
        end
        IN_VCOUNT: begin
          read_value[VCOUNT_W-1:0]            = cfg.vcount[lo_limit];
          read_value[VCOUNT_HI_LSB+:VCOUNT_W] = cfg.vcount[hi_limit];
        end
        default: read_value = '0;
      endcase
    end else begin
      unique case (reg_addr)
        REG_ALARM:   read_value[LIMITS-1:0] = alarm_q;
        REG_ACTIVE:  read_value[LIMITS-1:0] = cfg.active;
        REG_LIM_EN:  read_value[LIMITS-1:0] = lim_en_q;
        REG_IRQ_EN:  read_value[LIMITS-1:0] = irq_en_q;
        REG_STOP_EN: read_value[LIMITS-1:0] = stop_en_q;
        default:     read_value = '0;
      endcase
    end
  end

  // A flag is set by an onset and held while its violation is active; a one
  // written clears it, but a set in the same cycle wins.
  assign alarm_clear = (write_fire && !in_block && (reg_addr == REG_ALARM)) ?
                       apb_pwdata_i[LIMITS-1:0] : '0;
  assign alarm_set = cfg.onset | (cfg.active & lim_en_q);
  assign alarm_next = (alarm_q & ~alarm_clear) | alarm_set;
  assign lim_en_next = (write_fire && !in_block && (reg_addr == REG_LIM_EN)) ?
                       apb_pwdata_i[LIMITS-1:0] : lim_en_q;
  assign irq_en_next = (write_fire && !in_block && (reg_addr == REG_IRQ_EN)) ?
                       apb_pwdata_i[LIMITS-1:0] : irq_en_q;

  for (genvar input_idx = 0; input_idx < HK_INPUTS; input_idx++) begin : g_clear
    assign clear_write[input_idx] = write_fire && in_block && (in_reg == IN_CLEAR) &&
                                    (in_sel == HK_INPUT_W'(input_idx));
    assign cfg.clr_count[LIMIT_LO*HK_INPUTS+input_idx] = clear_write[input_idx] &&
                                                         apb_pwdata_i[CLEAR_LO_COUNT];
    assign cfg.clr_count[LIMIT_HI*HK_INPUTS+input_idx] = clear_write[input_idx] &&
                                                         apb_pwdata_i[CLEAR_HI_COUNT];
    assign cfg.clr_peak[input_idx] = clear_write[input_idx] && apb_pwdata_i[CLEAR_PEAK];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alarm_q     <= '0;
      lim_en_q    <= '0;
      irq_en_q    <= '0;
      stop_en_q   <= '0;
      persist_q   <= '0;
      signed_q    <= '0;
      low_q       <= '0;
      high_q      <= {HK_INPUTS{HIGH_RESET}};
      hyst_q      <= '0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
      alarm_pin_q <= 1'b0;
      irq_q       <= 1'b0;
      stop_q      <= 1'b0;
    end else begin
      pready_q    <= setup;
      pslverr_q   <= setup && access_err;
      prdata_q    <= (setup && !apb_pwrite_i && !access_err) ? read_value : '0;
      alarm_q     <= alarm_next;
      lim_en_q    <= lim_en_next;
      irq_en_q    <= irq_en_next;
      // The pins follow the registers on the same edge.
      alarm_pin_q <= |(alarm_next & lim_en_next);
      irq_q       <= |(alarm_next & irq_en_next);
      stop_q      <= |(cfg.onset & stop_en_q);
      if (write_fire && !in_block && (reg_addr == REG_STOP_EN)) begin
        stop_en_q <= apb_pwdata_i[LIMITS-1:0];
      end
      if (write_fire && in_block) begin
        unique case (in_reg)
          IN_CFG: begin
            persist_q[in_sel] <= apb_pwdata_i[PERSIST_W-1:0];
            signed_q[in_sel]  <= apb_pwdata_i[CFG_SIGNED];
          end
          IN_LOW:  low_q[in_sel] <= apb_pwdata_i[SAMPLE_W-1:0];
          IN_HIGH: high_q[in_sel] <= apb_pwdata_i[SAMPLE_W-1:0];
          IN_HYST: hyst_q[in_sel] <= apb_pwdata_i[SAMPLE_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

  assign cfg.lim_en = lim_en_q;
  assign cfg.fmt_signed = signed_q;
  assign cfg.persist = persist_q;
  assign cfg.low = low_q;
  assign cfg.high = high_q;
  assign cfg.hyst = hyst_q;

  assign apb_prdata_o = prdata_q;
  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign alarm_o = alarm_pin_q;
  assign irq_o = irq_q;
  assign stop_o = stop_q;

endmodule
