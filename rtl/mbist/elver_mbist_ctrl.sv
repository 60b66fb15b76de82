// Memory BIST controller: start and refusal, the March C- sequence over both
// memory test ports in lockstep, data backgrounds, retention pauses, the
// compare one cycle after each read, and the results of the last test.
module elver_mbist_ctrl
  import elver_mbist_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
          elver_mbist_cfg_if.ctrl cfg,
    input logic                   seq_running_i,
    input logic                   bist_start_i,
          elver_mtest_if.ctrl     mt_prog,
          elver_mtest_if.ctrl     mt_cap
);

  if (elver_pkg::CAP_DEPTH != WORDS) begin : gen_depth_check
    $error("elver_mbist_ctrl: the memories are tested in lockstep and need one depth");
  end
  if (VEC_W < PROG_W) begin : gen_width_check
    $error("elver_mbist_ctrl: the fail vector is narrower than the program memory's word");
  end

  typedef enum logic [1:0] {
    BIST_IDLE,
    BIST_OPS,
    BIST_PAUSE,
    BIST_LAST_CMP
  } bist_state_e;

  localparam logic [MEM_AW-1:0] ADDR_FIRST = '0;
  localparam logic [MEM_AW-1:0] ADDR_LAST = MEM_AW'(WORDS - 1);

  // Bit b of the checkerboard and column stripe words is b[0].
  function automatic logic [VEC_W-1:0] odd_bits();
    logic [VEC_W-1:0] word;
    for (int b = 0; b < VEC_W; b++) begin
      word[b] = b[0];
    end
    return word;
  endfunction

  localparam logic [VEC_W-1:0] ODD_BITS = odd_bits();

  // Background word D(a) at the full physical width; only the address
  // parity matters (memory BIST page, section 5).
  function automatic logic [VEC_W-1:0] background(logic [BG_W-1:0] bg, logic odd_addr);
    unique case (bg)
      BG_CHECKER: return odd_addr ? ~ODD_BITS : ODD_BITS;
      BG_COLUMN:  return ODD_BITS;
      default:    return '0;
    endcase
  endfunction

  function automatic logic two_ops(logic [ELEM_W-1:0] elem);
    return (elem != ELEM_M0) && (elem != ELEM_M5);
  endfunction

  function automatic logic descending(logic [ELEM_W-1:0] elem);
    return (elem == ELEM_M3) || (elem == ELEM_M4);
  endfunction

  function automatic logic [OP_W-1:0] march_op(logic [ELEM_W-1:0] elem, logic second);
    unique case (elem)
      ELEM_M0: return MOP_W0;
      ELEM_M1: return second ? MOP_W1 : MOP_R0;
      ELEM_M2: return second ? MOP_W0 : MOP_R1;
      ELEM_M3: return second ? MOP_W1 : MOP_R0;
      ELEM_M4: return second ? MOP_W0 : MOP_R1;
      // M5 reads only.
      default: return MOP_R0;
    endcase
  endfunction

  // The first selected background in code order.
  function automatic logic [BG_W-1:0] lowest_bg(logic [BGS-1:0] mask);
    if (mask[BG_SOLID]) begin
      return BG_SOLID;
    end else if (mask[BG_CHECKER]) begin
      return BG_CHECKER;
    end
    return BG_COLUMN;
  endfunction

  bist_state_e                    state_q;
  bist_state_e                    state_d;
  mbist_pos_t                     pos_q;
  mbist_pos_t                     pos_d;
  logic        [     PAUSE_W-1:0] pause_cnt_q;
  logic        [     PAUSE_W-1:0] pause_cnt_d;

  logic        [        MEMS-1:0] run_mem_q;
  logic        [         BGS-1:0] run_bg_q;
  logic                           run_stop_q;
  logic                           run_jtag_q;
  logic        [     PAUSE_W-1:0] run_pause_q;

  // The operation on the ports in this cycle, and the read compared in it.
  logic                           op_valid_q;
  logic        [        OP_W-1:0] op_q;
  logic                           chk_valid_q;
  logic        [        BG_W-1:0] chk_bg_q;
  logic        [      ELEM_W-1:0] chk_elem_q;
  logic        [      MEM_AW-1:0] chk_addr_q;
  logic        [        OP_W-1:0] chk_op_q;

  logic                           prog_test_mode_q;
  logic                           prog_we_q;
  logic        [      MEM_AW-1:0] prog_waddr_q;
  logic        [      PROG_W-1:0] prog_wdata_q;
  logic        [      MEM_AW-1:0] prog_raddr_q;
  logic                           cap_test_mode_q;
  logic                           cap_we_q;
  logic        [      MEM_AW-1:0] cap_waddr_q;
  logic        [       CAP_W-1:0] cap_wdata_q;
  logic        [      MEM_AW-1:0] cap_raddr_q;

  logic                           done_q;
  logic                           refused_q;
  logic                           stopped_q;
  logic        [        MEMS-1:0] fail_q;
  logic        [FAIL_COUNT_W-1:0] fail_count_q;
  logic                           first_valid_q;
  logic                           first_mem_q;
  logic        [        BG_W-1:0] first_bg_q;
  logic        [      ELEM_W-1:0] first_elem_q;
  logic        [      MEM_AW-1:0] first_addr_q;
  logic        [        OP_W-1:0] first_op_q;
  logic        [       VEC_W-1:0] first_vec_q;

  logic                           start_req;
  logic                           busy;
  logic                           accept;
  logic                           refuse;
  logic        [        MEMS-1:0] start_mem;
  logic        [         BGS-1:0] start_bg;
  mbist_pos_t                     start_pos;
  logic        [        MEMS-1:0] run_mem_d;

  logic                           last_op_of_addr;
  logic                           elem_down;
  logic                           last_addr;
  logic                           elem_end;
  logic                           more_bg;
  logic        [        BG_W-1:0] next_bg;
  logic                           test_end;
  logic                           pause_after;
  mbist_pos_t                     seq_next;

  logic                           issue;
  mbist_pos_t                     issue_pos;
  logic        [        OP_W-1:0] issue_op;
  logic                           issue_write;
  logic        [       VEC_W-1:0] issue_background;
  logic        [       VEC_W-1:0] issue_word;
  logic        [       VEC_W-1:0] issue_data;
  logic        [      MEM_AW-1:0] issue_raddr;
  logic                           end_now;
  logic                           stop_now;

  logic        [       VEC_W-1:0] expected;
  logic        [      PROG_W-1:0] prog_diff;
  logic        [       CAP_W-1:0] cap_diff;
  logic                           prog_fail;
  logic                           cap_fail;
  logic        [             1:0] fail_add;
  logic        [  FAIL_COUNT_W:0] fail_sum;

  // ------------------------------------------------------------ start
  // One request per cycle; a JTAG start in the same cycle as an APB start
  // takes its place with the default configuration.
  assign start_req = cfg.start | bist_start_i;
  assign busy = (state_q != BIST_IDLE);
  assign accept = start_req && !busy && !seq_running_i;
  assign refuse = start_req && (busy || seq_running_i);
  assign start_mem = bist_start_i ? DEFAULT_MEM : cfg.cfg_mem;
  assign start_bg = bist_start_i ? DEFAULT_BG : cfg.cfg_bg;
  assign run_mem_d = accept ? start_mem : run_mem_q;

  always_comb begin
    start_pos        = '0;
    start_pos.bg     = lowest_bg(start_bg);
    start_pos.elem   = ELEM_M0;
    start_pos.addr   = ADDR_FIRST;
    start_pos.second = 1'b0;
  end

  // ------------------------------------------------------------ sequence
  // Successor of the operation on the ports: the next operation of the
  // address, the next address, the next element, the next background.
  assign last_op_of_addr = !two_ops(pos_q.elem) || pos_q.second;
  assign elem_down = descending(pos_q.elem);
  assign last_addr = elem_down ? (pos_q.addr == ADDR_FIRST) : (pos_q.addr == ADDR_LAST);
  assign elem_end = last_op_of_addr && last_addr;

  always_comb begin
    more_bg = 1'b0;
    next_bg = pos_q.bg;
    if ((pos_q.bg == BG_SOLID) && run_bg_q[BG_CHECKER]) begin
      more_bg = 1'b1;
      next_bg = BG_CHECKER;
    end else if ((pos_q.bg != BG_COLUMN) && run_bg_q[BG_COLUMN]) begin
      more_bg = 1'b1;
      next_bg = BG_COLUMN;
    end
  end

  assign test_end = elem_end && (pos_q.elem == ELEM_M5) && !more_bg;
  // Retention: the memory holds the background after M0, its inverse after M1.
  assign pause_after = elem_end && ((pos_q.elem == ELEM_M0) || (pos_q.elem == ELEM_M1)) &&
                       (run_pause_q != '0);

  always_comb begin
    seq_next = pos_q;
    if (!last_op_of_addr) begin
      seq_next.second = 1'b1;
    end else if (!last_addr) begin
      seq_next.second = 1'b0;
      seq_next.addr   = elem_down ? pos_q.addr - MEM_AW'(1) : pos_q.addr + MEM_AW'(1);
    end else if (pos_q.elem != ELEM_M5) begin
      seq_next.second = 1'b0;
      seq_next.elem   = pos_q.elem + ELEM_W'(1);
      seq_next.addr   = descending(pos_q.elem + ELEM_W'(1)) ? ADDR_LAST : ADDR_FIRST;
    end else begin
      seq_next.second = 1'b0;
      seq_next.bg     = next_bg;
      seq_next.elem   = ELEM_M0;
      seq_next.addr   = ADDR_FIRST;
    end
  end

  // ------------------------------------------------------------ compare
  // The read on the ports in the previous cycle returns its word now.
  assign expected = background(chk_bg_q, chk_addr_q[0]) ^ {VEC_W{chk_op_q[MOP_INVERSE_BIT]}};
  assign prog_diff = (chk_valid_q && run_mem_q[MEM_PROG]) ? (mt_prog.rdata ^ expected[PROG_W-1:0]) : '0;
  assign cap_diff = (chk_valid_q && run_mem_q[MEM_CAP]) ? (mt_cap.rdata ^ expected[CAP_W-1:0]) : '0;
  assign prog_fail = |prog_diff;
  assign cap_fail = |cap_diff;
  assign fail_add = {1'b0, prog_fail} + {1'b0, cap_fail};
  assign fail_sum = {1'b0, fail_count_q} + (FAIL_COUNT_W + 1)'(fail_add);

  assign stop_now = busy && run_stop_q && (prog_fail || cap_fail);

  // ------------------------------------------------------------ control
  always_comb begin
    state_d     = state_q;
    pos_d       = pos_q;
    pause_cnt_d = pause_cnt_q;
    issue       = 1'b0;
    issue_pos   = pos_q;
    end_now     = 1'b0;
    unique case (state_q)
      BIST_IDLE: begin
        if (accept) begin
          state_d   = BIST_OPS;
          pos_d     = start_pos;
          issue     = 1'b1;
          issue_pos = start_pos;
        end
      end
      BIST_OPS: begin
        if (stop_now) begin
          state_d = BIST_IDLE;
          end_now = 1'b1;
        end else if (test_end) begin
          state_d = BIST_LAST_CMP;
        end else if (pause_after) begin
          state_d     = BIST_PAUSE;
          pos_d       = seq_next;
          pause_cnt_d = run_pause_q - PAUSE_W'(1);
        end else begin
          pos_d     = seq_next;
          issue     = 1'b1;
          issue_pos = seq_next;
        end
      end
      // No read is in flight in a pause: M0 and M1 end with a write.
      BIST_PAUSE: begin
        if (pause_cnt_q == '0) begin
          state_d = BIST_OPS;
          issue   = 1'b1;
        end else begin
          pause_cnt_d = pause_cnt_q - PAUSE_W'(1);
        end
      end
      BIST_LAST_CMP: begin
        state_d = BIST_IDLE;
        end_now = 1'b1;
      end
    endcase
  end

  // Port values of the next cycle. The read port reads in every cycle, so
  // in a write cycle it reads the inverse address, never the one written.
  assign issue_op = march_op(issue_pos.elem, issue_pos.second);
  assign issue_write = issue && !issue_op[MOP_READ_BIT];
  assign issue_background = background(issue_pos.bg, issue_pos.addr[0]);
  assign issue_word = issue_background ^ {VEC_W{issue_op[MOP_INVERSE_BIT]}};
  assign issue_data = issue_write ? issue_word : '0;
  assign issue_raddr = !issue ? '0 : (issue_write ? ~issue_pos.addr : issue_pos.addr);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q     <= BIST_IDLE;
      pos_q       <= '0;
      pause_cnt_q <= '0;
      op_valid_q  <= 1'b0;
      op_q        <= MOP_W0;
      chk_valid_q <= 1'b0;
      chk_bg_q    <= BG_SOLID;
      chk_elem_q  <= ELEM_M0;
      chk_addr_q  <= '0;
      chk_op_q    <= MOP_W0;
    end else begin
      state_q     <= state_d;
      pos_q       <= pos_d;
      pause_cnt_q <= pause_cnt_d;
      op_valid_q  <= issue;
      op_q        <= issue ? issue_op : MOP_W0;
      // A read still in flight when the test ends is never compared.
      chk_valid_q <= op_valid_q && op_q[MOP_READ_BIT] && !end_now;
      chk_bg_q    <= pos_q.bg;
      chk_elem_q  <= pos_q.elem;
      chk_addr_q  <= pos_q.addr;
      chk_op_q    <= op_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prog_test_mode_q <= 1'b0;
      prog_we_q        <= 1'b0;
      prog_waddr_q     <= '0;
      prog_wdata_q     <= '0;
      prog_raddr_q     <= '0;
      cap_test_mode_q  <= 1'b0;
      cap_we_q         <= 1'b0;
      cap_waddr_q      <= '0;
      cap_wdata_q      <= '0;
      cap_raddr_q      <= '0;
    end else begin
      prog_test_mode_q <= (state_d != BIST_IDLE) && run_mem_d[MEM_PROG];
      cap_test_mode_q  <= (state_d != BIST_IDLE) && run_mem_d[MEM_CAP];
      if ((state_d != BIST_IDLE) && run_mem_d[MEM_PROG]) begin
        prog_we_q    <= issue_write;
        prog_waddr_q <= issue_write ? issue_pos.addr : '0;
        prog_wdata_q <= issue_data[PROG_W-1:0];
        prog_raddr_q <= issue_raddr;
      end else begin
        prog_we_q    <= 1'b0;
        prog_waddr_q <= '0;
        prog_wdata_q <= '0;
        prog_raddr_q <= '0;
      end
      if ((state_d != BIST_IDLE) && run_mem_d[MEM_CAP]) begin
        cap_we_q    <= issue_write;
        cap_waddr_q <= issue_write ? issue_pos.addr : '0;
        cap_wdata_q <= issue_data[CAP_W-1:0];
        cap_raddr_q <= issue_raddr;
      end else begin
        cap_we_q    <= 1'b0;
        cap_waddr_q <= '0;
        cap_wdata_q <= '0;
        cap_raddr_q <= '0;
      end
    end
  end

  // ------------------------------------------------------------ results
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      run_mem_q   <= '0;
      run_bg_q    <= '0;
      run_stop_q  <= 1'b0;
      run_jtag_q  <= 1'b0;
      run_pause_q <= '0;
    end else if (accept) begin
      run_mem_q   <= start_mem;
      run_bg_q    <= start_bg;
      run_stop_q  <= bist_start_i ? DEFAULT_STOP : cfg.cfg_stop;
      run_jtag_q  <= bist_start_i;
      run_pause_q <= bist_start_i ? DEFAULT_PAUSE : cfg.cfg_pause;
    end
  end

  // A refusal in the same cycle wins over the clear.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (refuse) begin
      refused_q <= 1'b1;
    end else if (cfg.refused_clr) begin
      refused_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q        <= 1'b0;
      stopped_q     <= 1'b0;
      fail_q        <= '0;
      fail_count_q  <= '0;
      first_valid_q <= 1'b0;
      first_mem_q   <= 1'b0;
      first_bg_q    <= BG_SOLID;
      first_elem_q  <= ELEM_M0;
      first_addr_q  <= '0;
      first_op_q    <= MOP_W0;
      first_vec_q   <= '0;
    end else if (accept) begin
      done_q        <= 1'b0;
      stopped_q     <= 1'b0;
      fail_q        <= '0;
      fail_count_q  <= '0;
      first_valid_q <= 1'b0;
      first_mem_q   <= 1'b0;
      first_bg_q    <= BG_SOLID;
      first_elem_q  <= ELEM_M0;
      first_addr_q  <= '0;
      first_op_q    <= MOP_W0;
      first_vec_q   <= '0;
    end else begin
      if (end_now) begin
        done_q    <= 1'b1;
        stopped_q <= stop_now;
      end
      fail_q[MEM_PROG] <= fail_q[MEM_PROG] | prog_fail;
      fail_q[MEM_CAP]  <= fail_q[MEM_CAP] | cap_fail;
      fail_count_q     <= fail_sum[FAIL_COUNT_W] ? FAIL_COUNT_MAX : fail_sum[FAIL_COUNT_W-1:0];
      // The first failing compare; the program memory when both fail in it.
      if (!first_valid_q && (prog_fail || cap_fail)) begin
        first_valid_q <= 1'b1;
        first_mem_q   <= !prog_fail;
        first_bg_q    <= chk_bg_q;
        first_elem_q  <= chk_elem_q;
        first_addr_q  <= chk_addr_q;
        first_op_q    <= chk_op_q;
        first_vec_q   <= prog_fail ? VEC_W'(prog_diff) : VEC_W'(cap_diff);
      end
    end
  end

  // ------------------------------------------------------------ outputs
  assign mt_prog.test_mode = prog_test_mode_q;
  assign mt_prog.we = prog_we_q;
  assign mt_prog.waddr = prog_waddr_q;
  assign mt_prog.wdata = prog_wdata_q;
  assign mt_prog.raddr = prog_raddr_q;
  assign mt_cap.test_mode = cap_test_mode_q;
  assign mt_cap.we = cap_we_q;
  assign mt_cap.waddr = cap_waddr_q;
  assign mt_cap.wdata = cap_wdata_q;
  assign mt_cap.raddr = cap_raddr_q;

  assign cfg.busy = busy;
  assign cfg.done = done_q;
  assign cfg.refused = refused_q;
  assign cfg.stopped = stopped_q;
  assign cfg.fail = fail_q;
  assign cfg.run_mem = run_mem_q;
  assign cfg.run_bg = run_bg_q;
  assign cfg.run_stop = run_stop_q;
  assign cfg.run_jtag = run_jtag_q;
  assign cfg.fail_count = fail_count_q;
  assign cfg.first_valid = first_valid_q;
  assign cfg.first_mem = first_mem_q;
  assign cfg.first_addr = first_addr_q;
  assign cfg.first_elem = first_elem_q;
  assign cfg.first_op = first_op_q;
  assign cfg.first_bg = first_bg_q;
  assign cfg.first_vec = first_vec_q;
  assign cfg.ev_done = end_now;

endmodule
