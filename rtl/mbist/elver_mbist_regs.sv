// Memory BIST register block: AMBA 3 APB slave with zero wait states
// (PREADY, PRDATA and PSLVERR from flops), configuration, status and
// results, interrupt status and pin, and the result vector for the TAP.
module elver_mbist_regs
  import elver_mbist_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
           elver_mbist_cfg_if.regs                cfg,
    input  logic                                  apb_psel_i,
    input  logic                                  apb_penable_i,
    input  logic                                  apb_pwrite_i,
    input  logic                   [  APB_AW-1:0] apb_paddr_i,
    input  logic                   [  WORD_W-1:0] apb_pwdata_i,
    output logic                   [  WORD_W-1:0] apb_prdata_o,
    output logic                                  apb_pready_o,
    output logic                                  apb_pslverr_o,
    output logic                                  irq_o,
    output logic                   [RESULT_W-1:0] bist_result_o
);

  localparam int unsigned VEC_HI_W = VEC_W - WORD_W;
  localparam logic [RES_COUNT_W-1:0] RES_COUNT_MAX = '1;

  logic [       MEMS-1:0] cfg_mem_q;
  logic [        BGS-1:0] cfg_bg_q;
  logic                   cfg_stop_q;
  logic [    PAUSE_W-1:0] pause_q;
  logic                   irq_en_q;
  logic                   irq_status_q;
  logic                   pready_q;
  logic                   pslverr_q;
  logic [     WORD_W-1:0] prdata_q;
  logic                   irq_q;
  logic [   RESULT_W-1:0] result_q;

  logic [     REG_AW-1:0] reg_addr;
  logic                   setup;
  logic                   write_fire;
  logic                   mapped;
  logic                   read_only;
  logic                   cfg_empty;
  logic                   access_err;
  logic [     WORD_W-1:0] read_value;
  logic [       MEMS-1:0] pass;
  logic [  BIT_IDX_W-1:0] first_bit;
  logic [RES_COUNT_W-1:0] count_view;
  logic [   RESULT_W-1:0] result_d;
  logic                   irq_clear;

  assign reg_addr = apb_paddr_i[APB_AW-1:2];
  assign setup = apb_psel_i && !apb_penable_i;
  // Errors are decided in the setup phase and registered with PSLVERR, so
  // the access phase only carries out what was accepted.
  assign write_fire = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i && !pslverr_q;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (reg_addr)
      REG_CTRL, REG_CFG, REG_PAUSE, REG_IRQ_EN, REG_IRQ_STATUS: begin
      end
      REG_STATUS, REG_FAIL_COUNT, REG_FIRST_FAIL, REG_FAIL_BITS_LO, REG_FAIL_BITS_HI, REG_RESULT: begin
        read_only = 1'b1;
      end
      default: mapped = 1'b0;
    endcase
  end

  // A configuration with no memory or no background would test nothing.
  assign cfg_empty = (apb_pwdata_i[CFG_MEM_LSB+:MEMS] == '0) ||
                     (apb_pwdata_i[CFG_BG_LSB+:BGS] == '0);
  assign access_err = !mapped || (apb_pwrite_i && (read_only || ((reg_addr == REG_CFG) && cfg_empty)));

  // A memory passes only a test that included it and ran to its end.
  assign pass[MEM_PROG] = cfg.done && cfg.run_mem[MEM_PROG] && !cfg.fail[MEM_PROG] && !cfg.stopped;
  assign pass[MEM_CAP] = cfg.done && cfg.run_mem[MEM_CAP] && !cfg.fail[MEM_CAP] && !cfg.stopped;

  // Lowest failing bit of the first fail vector: the failing column of a
  // single-bit fault.
  always_comb begin
    first_bit = '0;
    for (int b = VEC_W - 1; b >= 0; b--) begin
      if (cfg.first_vec[b]) begin
        first_bit = BIT_IDX_W'(b);
      end
    end
  end

  assign count_view = (cfg.fail_count > FAIL_COUNT_W'(RES_COUNT_MAX)) ? RES_COUNT_MAX
                                                                       : cfg.fail_count[RES_COUNT_W-1:0];

  always_comb begin
    result_d                             = '0;
    result_d[RES_DONE]                   = cfg.done;
    result_d[RES_BUSY]                   = cfg.busy;
    result_d[RES_REFUSED]                = cfg.refused;
    result_d[RES_STOPPED]                = cfg.stopped;
    result_d[RES_PASS_LSB+:MEMS]         = pass;
    result_d[RES_FAIL_LSB+:MEMS]         = cfg.fail;
    result_d[RES_MEM]                    = cfg.first_mem;
    result_d[RES_ADDR_LSB+:MEM_AW]       = cfg.first_addr;
    result_d[RES_ELEM_LSB+:ELEM_W]       = cfg.first_elem;
    result_d[RES_OP_LSB+:OP_W]           = cfg.first_op;
    result_d[RES_BG_LSB+:BG_W]           = cfg.first_bg;
    result_d[RES_BIT_LSB+:BIT_IDX_W]     = first_bit;
    result_d[RES_COUNT_LSB+:RES_COUNT_W] = count_view;
  end

  always_comb begin
    read_value = '0;
    unique case (reg_addr)
      REG_CFG: begin
        read_value[CFG_MEM_LSB+:MEMS] = cfg_mem_q;
        read_value[CFG_BG_LSB+:BGS]   = cfg_bg_q;
        read_value[CFG_STOP]          = cfg_stop_q;
      end
      REG_PAUSE:        read_value[PAUSE_W-1:0] = pause_q;
      REG_STATUS: begin
        read_value[STATUS_BUSY]              = cfg.busy;
        read_value[STATUS_DONE]              = cfg.done;
        read_value[STATUS_REFUSED]           = cfg.refused;
        read_value[STATUS_STOPPED]           = cfg.stopped;
        read_value[STATUS_PASS_LSB+:MEMS]    = pass;
        read_value[STATUS_FAIL_LSB+:MEMS]    = cfg.fail;
        read_value[STATUS_RUN_MEM_LSB+:MEMS] = cfg.run_mem;
        read_value[STATUS_RUN_BG_LSB+:BGS]   = cfg.run_bg;
        read_value[STATUS_RUN_STOP]          = cfg.run_stop;
        read_value[STATUS_RUN_JTAG]          = cfg.run_jtag;
      end
      REG_FAIL_COUNT:   read_value[FAIL_COUNT_W-1:0] = cfg.fail_count;
      REG_FIRST_FAIL: begin
        read_value[FIRST_ADDR_LSB+:MEM_AW] = cfg.first_addr;
        read_value[FIRST_ELEM_LSB+:ELEM_W] = cfg.first_elem;
        read_value[FIRST_OP_LSB+:OP_W]     = cfg.first_op;
        read_value[FIRST_BG_LSB+:BG_W]     = cfg.first_bg;
        read_value[FIRST_MEM]              = cfg.first_mem;
        read_value[FIRST_VALID]            = cfg.first_valid;
      end
      REG_FAIL_BITS_LO: read_value = cfg.first_vec[WORD_W-1:0];
      REG_FAIL_BITS_HI: read_value[VEC_HI_W-1:0] = cfg.first_vec[VEC_W-1:WORD_W];
      REG_IRQ_EN:       read_value[IRQ_DONE] = irq_en_q;
      REG_IRQ_STATUS:   read_value[IRQ_DONE] = irq_status_q;
      REG_RESULT:       read_value = result_q;
      // CTRL holds actions only and reads 0.
      default:          read_value = '0;
    endcase
  end

  assign irq_clear = write_fire && (reg_addr == REG_IRQ_STATUS) && apb_pwdata_i[IRQ_DONE];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_mem_q    <= DEFAULT_MEM;
      cfg_bg_q     <= DEFAULT_BG;
      cfg_stop_q   <= DEFAULT_STOP;
      pause_q      <= DEFAULT_PAUSE;
      irq_en_q     <= 1'b0;
      irq_status_q <= 1'b0;
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      prdata_q     <= '0;
      irq_q        <= 1'b0;
      result_q     <= '0;
    end else begin
      pready_q     <= setup;
      pslverr_q    <= setup && access_err;
      prdata_q     <= (setup && !apb_pwrite_i && !access_err) ? read_value : '0;
      // The end of a test wins over a clear in the same cycle.
      irq_status_q <= (irq_status_q && !irq_clear) || cfg.ev_done;
      irq_q        <= irq_status_q && irq_en_q;
      result_q     <= result_d;
      if (write_fire) begin
        unique case (reg_addr)
          REG_CFG: begin
            cfg_mem_q  <= apb_pwdata_i[CFG_MEM_LSB+:MEMS];
            cfg_bg_q   <= apb_pwdata_i[CFG_BG_LSB+:BGS];
            cfg_stop_q <= apb_pwdata_i[CFG_STOP];
          end
          REG_PAUSE:  pause_q <= apb_pwdata_i[PAUSE_W-1:0];
          REG_IRQ_EN: irq_en_q <= apb_pwdata_i[IRQ_DONE];
          default: begin
          end
        endcase
      end
    end
  end

  // Actions act on the edge that ends the access phase.
  assign cfg.start = write_fire && (reg_addr == REG_CTRL) && apb_pwdata_i[CTRL_START];
  assign cfg.refused_clr = write_fire && (reg_addr == REG_CTRL) && apb_pwdata_i[CTRL_REFUSED_CLR];
  assign cfg.cfg_mem = cfg_mem_q;
  assign cfg.cfg_bg = cfg_bg_q;
  assign cfg.cfg_stop = cfg_stop_q;
  assign cfg.cfg_pause = pause_q;

  assign apb_prdata_o = prdata_q;
  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign irq_o = irq_q;
  assign bist_result_o = result_q;

endmodule
