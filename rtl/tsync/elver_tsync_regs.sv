// Time-sync register block: AMBA 3 APB slave with zero wait states (PREADY,
// PRDATA and PSLVERR from flops), configuration, preset, sticky flags with
// write-one-to-clear, counters, drift minimum and maximum, interrupt pin.
module elver_tsync_regs
  import elver_tsync_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
           elver_tsync_cfg_if.regs              cfg,
    input  logic                                apb_psel_i,
    input  logic                                apb_penable_i,
    input  logic                                apb_pwrite_i,
    input  logic                   [APB_AW-1:0] apb_paddr_i,
    input  logic                   [WORD_W-1:0] apb_pwdata_i,
    output logic                   [WORD_W-1:0] apb_prdata_o,
    output logic                                apb_pready_o,
    output logic                                apb_pslverr_o,
    output logic                                irq_o
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  logic                mode_q;
  logic                edge_q;
  logic [FILTER_W-1:0] filter_q;
  logic [PERIOD_W-1:0] period_q;
  logic [   TOL_W-1:0] tol_q;
  logic [  WORD_W-1:0] preset_q;
  logic                preset_pend_q;
  logic [STICKY_W-1:0] sticky_q;
  logic [STICKY_W-1:0] irq_en_q;
  logic [  WORD_W-1:0] drift_q;
  logic [  WORD_W-1:0] drift_min_q;
  logic [  WORD_W-1:0] drift_max_q;
  logic                drift_valid_q;
  logic [   CNT_W-1:0] accept_cnt_q;
  logic [   CNT_W-1:0] reject_cnt_q;
  logic [   CNT_W-1:0] miss_cnt_q;
  logic                pready_q;
  logic                pslverr_q;
  logic [  WORD_W-1:0] prdata_q;
  logic                irq_q;

  logic [  REG_AW-1:0] reg_addr;
  logic                setup;
  logic                write_fire;
  logic                mapped;
  logic                read_only;
  logic                idle_only;
  logic                access_err;
  logic [  WORD_W-1:0] read_value;
  logic                cmd_write;
  logic                clear;
  logic                preset_write;
  logic [STICKY_W-1:0] sticky_events;
  logic [STICKY_W-1:0] sticky_clear;

  assign reg_addr = apb_paddr_i[APB_AW-1:2];
  assign setup = apb_psel_i && !apb_penable_i;
  // Errors are decided in the setup phase and registered with PSLVERR, so
  // the access phase only carries out what was accepted.
  assign write_fire = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i && !pslverr_q;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    idle_only = 1'b0;
    unique case (reg_addr)
      REG_CMD, REG_PRESET, REG_STICKY, REG_IRQ_EN: begin
      end
      REG_CONFIG, REG_FILTER, REG_PERIOD, REG_TOLERANCE: idle_only = 1'b1;
      REG_STATUS, REG_DRIFT, REG_DRIFT_MIN, REG_DRIFT_MAX, REG_ACCEPT_CNT, REG_REJECT_CNT,
      REG_MISS_CNT, REG_DESYNC_CNT: begin
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  // The window rules need a period of at least one cycle.
  assign access_err = !mapped || (apb_pwrite_i &&
                                  (read_only || (idle_only && (cfg.state != TS_DISARMED)) ||
                                   ((reg_addr == REG_PERIOD) &&
                                    (apb_pwdata_i[PERIOD_W-1:0] == '0))));

  always_comb begin
    read_value = '0;
    unique case (reg_addr)
      REG_CONFIG: begin
        read_value[CONFIG_MODE] = mode_q;
        read_value[CONFIG_EDGE] = edge_q;
      end
      REG_STATUS: begin
        read_value[STATUS_STATE_LSB+:$bits(ts_state_e)] = cfg.state;
        read_value[STATUS_PRESET_PEND]                  = preset_pend_q;
        read_value[STATUS_DESYNC]                       = cfg.desync;
        read_value[STATUS_LEVEL]                        = cfg.level;
        read_value[STATUS_DRIFT_VALID]                  = drift_valid_q;
      end
      REG_FILTER:     read_value[FILTER_W-1:0] = filter_q;
      REG_PERIOD:     read_value[PERIOD_W-1:0] = period_q;
      REG_TOLERANCE:  read_value[TOL_W-1:0] = tol_q;
      REG_PRESET:     read_value = preset_q;
      REG_STICKY:     read_value[STICKY_W-1:0] = sticky_q;
      REG_IRQ_EN:     read_value[STICKY_W-1:0] = irq_en_q;
      REG_DRIFT:      read_value = drift_q;
      REG_DRIFT_MIN:  read_value = drift_min_q;
      REG_DRIFT_MAX:  read_value = drift_max_q;
      REG_ACCEPT_CNT: read_value[CNT_W-1:0] = accept_cnt_q;
      REG_REJECT_CNT: read_value[CNT_W-1:0] = reject_cnt_q;
      REG_MISS_CNT:   read_value[CNT_W-1:0] = miss_cnt_q;
      REG_DESYNC_CNT: read_value[DESYNC_W-1:0] = cfg.desync_cnt;
      default:        read_value = '0;
    endcase
  end

  assign cmd_write = write_fire && (reg_addr == REG_CMD);
  assign clear = cmd_write && apb_pwdata_i[CMD_CLEAR];
  assign preset_write = write_fire && (reg_addr == REG_PRESET);

  // Events set their flag; a one written clears it, but an event wins.
  assign sticky_events[STICKY_ACCEPTED] = cfg.accept;
  assign sticky_events[STICKY_REJECTED] = cfg.reject;
  assign sticky_events[STICKY_MISSED] = cfg.miss;
  assign sticky_events[STICKY_DESYNC] = cfg.desync_ev;
  assign sticky_events[STICKY_LOAD_LOST] = cfg.load_lost;
  assign sticky_clear = (write_fire && (reg_addr == REG_STICKY)) ? apb_pwdata_i[STICKY_W-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mode_q        <= MODE_ONE_SHOT;
      edge_q        <= 1'b0;
      filter_q      <= FILTER_RESET;
      period_q      <= PERIOD_RESET;
      tol_q         <= TOL_RESET;
      preset_q      <= '0;
      preset_pend_q <= 1'b0;
      sticky_q      <= '0;
      irq_en_q      <= '0;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      prdata_q      <= '0;
      irq_q         <= 1'b0;
    end else begin
      pready_q      <= setup;
      pslverr_q     <= setup && access_err;
      prdata_q      <= (setup && !apb_pwrite_i && !access_err) ? read_value : '0;
      sticky_q      <= (sticky_q & ~sticky_clear) | sticky_events;
      irq_q         <= |(sticky_q & irq_en_q);
      // A PRESET write in the cycle of an accepted pulse is kept for the
      // next pulse.
      preset_pend_q <= preset_write || (preset_pend_q && !cfg.accept);
      if (write_fire) begin
        unique case (reg_addr)
          REG_CONFIG: begin
            mode_q <= apb_pwdata_i[CONFIG_MODE];
            edge_q <= apb_pwdata_i[CONFIG_EDGE];
          end
          REG_FILTER:    filter_q <= apb_pwdata_i[FILTER_W-1:0];
          REG_PERIOD:    period_q <= apb_pwdata_i[PERIOD_W-1:0];
          REG_TOLERANCE: tol_q <= apb_pwdata_i[TOL_W-1:0];
          REG_PRESET:    preset_q <= apb_pwdata_i;
          REG_IRQ_EN:    irq_en_q <= apb_pwdata_i[STICKY_W-1:0];
          default: begin
          end
        endcase
      end
    end
  end

  // Counters and drift statistics: a clear in the cycle of an event acts
  // first, then the event.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accept_cnt_q  <= '0;
      reject_cnt_q  <= '0;
      miss_cnt_q    <= '0;
      drift_q       <= '0;
      drift_min_q   <= '0;
      drift_max_q   <= '0;
      drift_valid_q <= 1'b0;
    end else begin
      if (clear) begin
        accept_cnt_q <= CNT_W'(cfg.accept);
        reject_cnt_q <= CNT_W'(cfg.reject);
        miss_cnt_q   <= CNT_W'(cfg.miss);
      end else begin
        if (cfg.accept && (accept_cnt_q != CNT_MAX)) begin
          accept_cnt_q <= accept_cnt_q + 1'b1;
        end
        if (cfg.reject && (reject_cnt_q != CNT_MAX)) begin
          reject_cnt_q <= reject_cnt_q + 1'b1;
        end
        if (cfg.miss && (miss_cnt_q != CNT_MAX)) begin
          miss_cnt_q <= miss_cnt_q + 1'b1;
        end
      end

      if (cfg.accept) begin
        drift_q <= cfg.drift;
      end
      if (cfg.accept && (clear || !drift_valid_q)) begin
        drift_min_q   <= cfg.drift;
        drift_max_q   <= cfg.drift;
        drift_valid_q <= 1'b1;
      end else if (cfg.accept) begin
        if ($signed(cfg.drift) < $signed(drift_min_q)) begin
          drift_min_q <= cfg.drift;
        end
        if ($signed(cfg.drift) > $signed(drift_max_q)) begin
          drift_max_q <= cfg.drift;
        end
      end else if (clear) begin
        drift_min_q   <= '0;
        drift_max_q   <= '0;
        drift_valid_q <= 1'b0;
      end
    end
  end

  // Actions act on the edge that ends the access phase.
  assign cfg.edge_sel = edge_q;
  assign cfg.filter_len = filter_q;
  assign cfg.mode = mode_q;
  assign cfg.period = period_q;
  assign cfg.tolerance = tol_q;
  assign cfg.preset = preset_q;
  assign cfg.preset_pend = preset_pend_q;
  assign cfg.arm = cmd_write && apb_pwdata_i[CMD_ARM];
  assign cfg.stop = cmd_write && apb_pwdata_i[CMD_STOP];

  assign apb_prdata_o = prdata_q;
  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign irq_o = irq_q;

endmodule
