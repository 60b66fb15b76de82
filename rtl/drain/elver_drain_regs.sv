// Drain engine register block: AMBA 3 APB slave with zero wait states
// (PREADY, PRDATA and PSLVERR from flops), control and ring registers,
// interrupt status with write-one-to-clear and the interrupt pin.
module elver_drain_regs
  import elver_pkg::*;
  import elver_drain_pkg::*;
#(
    localparam int unsigned CAP_LEVEL_W = $clog2(CAP_DEPTH) + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
           elver_drain_cfg_if.regs                   cfg,
    input  logic                                     apb_psel_i,
    input  logic                                     apb_penable_i,
    input  logic                                     apb_pwrite_i,
    input  logic                   [     APB_AW-1:0] apb_paddr_i,
    input  logic                   [     WORD_W-1:0] apb_pwdata_i,
    output logic                   [     WORD_W-1:0] apb_prdata_o,
    output logic                                     apb_pready_o,
    output logic                                     apb_pslverr_o,
    output logic                                     irq_o,
    output logic                                     drain_req_o,
    input  logic                                     drain_owner_i,
    input  logic                   [CAP_LEVEL_W-1:0] cap_level_i,
    input  logic                                     cap_overflow_i,
    input  logic                   [    COUNT_W-1:0] cap_dropped_count_i
);

  logic              en_q;
  logic              owner_q;
  logic [IDLE_W-1:0] idle_time_q;
  logic [ IRQ_W-1:0] irq_en_q;
  logic [ LVL_W-1:0] irq_thresh_q;
  logic [ IRQ_W-1:0] irq_status_q;
  logic [BASE_W-1:0] ring_base_q;
  logic [SIZE_W-1:0] ring_size_q;
  logic              rd_wrap_q;
  logic [ IDX_W-1:0] rd_idx_q;
  logic              pready_q;
  logic              pslverr_q;
  logic [WORD_W-1:0] prdata_q;
  logic              irq_q;

  logic [REG_AW-1:0] reg_addr;
  logic              setup;
  logic              write_fire;
  logic              mapped;
  logic              read_only;
  logic              idle_only;
  logic              engine_idle;
  logic              rd_ok;
  logic              access_err;
  logic [WORD_W-1:0] read_value;
  logic [ IDX_W-1:0] ring_cap;
  logic              new_rd_wrap;
  logic [ IDX_W-1:0] new_rd_idx;
  logic [ LVL_W-1:0] new_level;
  logic [ IRQ_W-1:0] irq_events;
  logic [ IRQ_W-1:0] irq_clear;

  assign reg_addr = apb_paddr_i[APB_AW-1:2];
  assign setup = apb_psel_i && !apb_penable_i;
  // Errors are decided in the setup phase and registered with PSLVERR, so
  // the access phase only carries out what was accepted.
  assign write_fire = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i && !pslverr_q;
  assign engine_idle = !en_q && !cfg.busy;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    idle_only = 1'b0;
    unique case (reg_addr)
      REG_CTRL, REG_IDLE_TIME, REG_IRQ_EN, REG_IRQ_THRESH, REG_IRQ_STATUS, REG_RING_RD: begin
      end
      REG_RING_BASE, REG_RING_SIZE, REG_SEQ: idle_only = 1'b1;
      REG_STATUS, REG_RING_WR, REG_RING_LEVEL, REG_WRITTEN, REG_ERR_ADDR, REG_FIFO_STAT: begin
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  // RING_RD may only move forward: a valid position in the ring, not past
  // the write index, and a level no larger than the current one.
  assign ring_cap = IDX_W'({ring_size_q, BUF_AW'(0)});
  assign new_rd_wrap = apb_pwdata_i[RD_WRAP_BIT];
  assign new_rd_idx = apb_pwdata_i[IDX_W-1:0];

  elver_drain_ring_level u_new_level (
      .wr_wrap_i(cfg.wr_wrap),
      .wr_idx_i (cfg.wr_idx),
      .rd_wrap_i(new_rd_wrap),
      .rd_idx_i (new_rd_idx),
      .cap_i    (ring_cap),
      .level_o  (new_level)
  );

  assign rd_ok = (new_rd_idx < ring_cap) &&
                 (((new_rd_wrap == cfg.wr_wrap) && (new_rd_idx <= cfg.wr_idx)) ||
                  ((new_rd_wrap != cfg.wr_wrap) && (new_rd_idx >= cfg.wr_idx))) &&
                 (new_level <= cfg.level);

  assign access_err = !mapped || (apb_pwrite_i && (read_only || (idle_only && !engine_idle) ||
                                                   ((reg_addr == REG_RING_RD) && !rd_ok)));

  always_comb begin
    read_value = '0;
    unique case (reg_addr)
      REG_CTRL: begin
        read_value[CTRL_EN]    = en_q;
        read_value[CTRL_OWNER] = owner_q;
      end
      REG_STATUS: begin
        read_value[STATUS_BUSY]       = cfg.busy;
        read_value[STATUS_FULL]       = cfg.full;
        read_value[STATUS_ERROR]      = cfg.error;
        read_value[STATUS_OWNER]      = drain_owner_i;
        read_value[STATUS_FLUSH_PEND] = cfg.flush_pend;
      end
      REG_IDLE_TIME:  read_value[IDLE_W-1:0] = idle_time_q;
      REG_IRQ_EN:     read_value[IRQ_W-1:0] = irq_en_q;
      REG_IRQ_THRESH: read_value[LVL_W-1:0] = irq_thresh_q;
      REG_IRQ_STATUS: read_value[IRQ_W-1:0] = irq_status_q;
      REG_RING_BASE:  read_value[WORD_W-1:SLOT_SHIFT] = ring_base_q;
      REG_RING_SIZE:  read_value[SIZE_W-1:0] = ring_size_q;
      REG_RING_WR: begin
        read_value[IDX_W-1:0]   = cfg.wr_idx;
        read_value[RD_WRAP_BIT] = cfg.wr_wrap;
      end
      REG_RING_RD: begin
        read_value[IDX_W-1:0]   = rd_idx_q;
        read_value[RD_WRAP_BIT] = rd_wrap_q;
      end
      REG_RING_LEVEL: read_value[LVL_W-1:0] = cfg.level;
      REG_SEQ:        read_value[SEQ_W-1:0] = cfg.seq_next;
      REG_WRITTEN:    read_value = cfg.written;
      REG_ERR_ADDR:   read_value = cfg.err_addr;
      REG_FIFO_STAT: begin
        read_value[COUNT_W-1:0]                  = cap_dropped_count_i;
        read_value[FSTAT_LEVEL_LSB+:CAP_LEVEL_W] = cap_level_i;
        read_value[FSTAT_OVERFLOW]               = cap_overflow_i;
      end
      default:        read_value = '0;
    endcase
  end

  // Events set their bit; a one written clears it, but an event wins.
  assign irq_events[IRQ_LEVEL] = cfg.level > irq_thresh_q;
  assign irq_events[IRQ_ERROR] = cfg.ev_error;
  assign irq_events[IRQ_FLUSH_DONE] = cfg.ev_flush_done;
  assign irq_clear = (write_fire && (reg_addr == REG_IRQ_STATUS)) ? apb_pwdata_i[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      en_q         <= 1'b0;
      owner_q      <= 1'b0;
      idle_time_q  <= IDLE_TIME_RESET;
      irq_en_q     <= '0;
      irq_thresh_q <= '0;
      irq_status_q <= '0;
      ring_base_q  <= '0;
      ring_size_q  <= '0;
      rd_wrap_q    <= 1'b0;
      rd_idx_q     <= '0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      irq_q        <= 1'b0;
    end else begin
      pready_q     <= setup;
      pslverr_q    <= setup && access_err;
      prdata_q     <= (setup && !apb_pwrite_i && !access_err) ? read_value : '0;
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_events;
      irq_q        <= |(irq_status_q & irq_en_q);
      if (write_fire) begin
        unique case (reg_addr)
          REG_CTRL: begin
            en_q    <= apb_pwdata_i[CTRL_EN];
            owner_q <= apb_pwdata_i[CTRL_OWNER];
          end
          REG_IDLE_TIME:  idle_time_q <= apb_pwdata_i[IDLE_W-1:0];
          REG_IRQ_EN:     irq_en_q <= apb_pwdata_i[IRQ_W-1:0];
          REG_IRQ_THRESH: irq_thresh_q <= apb_pwdata_i[LVL_W-1:0];
          REG_RING_BASE: begin
            ring_base_q <= apb_pwdata_i[WORD_W-1:SLOT_SHIFT];
            rd_wrap_q   <= 1'b0;
            rd_idx_q    <= '0;
          end
          REG_RING_SIZE: begin
            ring_size_q <= apb_pwdata_i[SIZE_W-1:0];
            rd_wrap_q   <= 1'b0;
            rd_idx_q    <= '0;
          end
          REG_RING_RD: begin
            rd_wrap_q <= new_rd_wrap;
            rd_idx_q  <= new_rd_idx;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Actions act on the edge that ends the access phase.
  assign cfg.en = en_q;
  assign cfg.owner_req = owner_q;
  assign cfg.flush_req = write_fire && (reg_addr == REG_CTRL) && apb_pwdata_i[CTRL_FLUSH] &&
                         apb_pwdata_i[CTRL_EN];
  assign cfg.err_clr = write_fire && (reg_addr == REG_CTRL) && apb_pwdata_i[CTRL_ERR_CLR];
  assign cfg.idle_time = idle_time_q;
  assign cfg.ring_base = ring_base_q;
  assign cfg.ring_size = ring_size_q;
  assign cfg.ring_reset = write_fire &&
                          ((reg_addr == REG_RING_BASE) || (reg_addr == REG_RING_SIZE));
  assign cfg.rd_wrap = rd_wrap_q;
  assign cfg.rd_idx = rd_idx_q;
  assign cfg.seq_load = write_fire && (reg_addr == REG_SEQ);
  assign cfg.seq_value = apb_pwdata_i[SEQ_W-1:0];

  assign apb_prdata_o = prdata_q;
  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign irq_o = irq_q;
  assign drain_req_o = owner_q;

endmodule
