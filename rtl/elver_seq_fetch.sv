// elver-seq fetch unit: program memory with written-word and ENDLOOP maps,
// the F and D stages, predecode and predecode errors, the two-level loop
// stack with ENDLOOP folding and LOOP-0 skip, the idle prefetch, and the
// program RAM's memory test port.
module elver_seq_fetch
  import elver_pkg::*;
#(
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN
) (
    input logic                clk_i,
    input logic                rst_ni,
          elver_prog_if.mem    prog,
          elver_instr_if.fetch instr,
          elver_mtest_if.ram   mtest,
    // either memory of the core is under memory test
    input logic                mem_test_i
);

  // Pipeline and skid buffer.
  //
  // F presents an address to the synchronous program RAM; the word returns
  // in the next cycle (the word "in flight") and is predecoded in that cycle.
  // The same predecode resolves the address of the word's successor (loop
  // redirect, pop, two pops, LOOP-0 or empty-body skip) and updates the loop
  // stack, so F presents the successor's address in that very cycle: one word
  // per cycle with no gap, at the cost of one combinational path from the RAM
  // output through predecode to the RAM address.
  //
  // Predecoded words are held in two registers: D, which exec sees, and a
  // prefetch entry P behind it. A read is started only when, after this
  // cycle's issue, D and P could still absorb its word next cycle even if
  // exec then holds, so the word in flight always has a place. From the first
  // word on, D, P and the word in flight hold two words between them: D always
  // has its successor in P or in flight, and an issue always finds the next
  // word ready. The read address itself never depends on issue; issue only
  // decides whether the word being read counts, which keeps the late issue
  // decision of exec off the RAM address path.

  typedef struct packed {
    logic [PROG_AW-1:0]    start;
    logic [PROG_AW-1:0]    last;
    logic [LOOP_CNT_W-1:0] remaining;
  } loop_entry_t;

  localparam logic [PC_W-1:0] PC_START = '0;
  // Only the legal ENDLOOP word closes a loop; one with reserved bits set at
  // a LOOP's end makes that LOOP a structure error.
  localparam logic [PROG_WIDTH-1:0] ENDLOOP_WORD = {MAJ_ENDLOOP, FIELD_W'(0)};
  localparam logic [LOOP_OFS_W-1:0] EMPTY_BODY_OFS = LOOP_OFS_W'(1);
  // DACW bits at and above the frame length are reserved.
  localparam logic [FIELD_W-1:0] DACW_RSV_MASK = ~FIELD_W'((64'd1 << DAC_FRAME_LEN_P) - 64'd1);
  localparam logic [SRC_W-1:0] SRC_ILLEGAL_LO = 4'd12;
  localparam logic [SRC_W-1:0] SRC_ILLEGAL_HI = 4'd14;

  // ------------------------------------------------------------ state
  logic        [PROG_DEPTH-1:0] written_q;
  logic        [PROG_DEPTH-1:0] endloop_q;

  logic                         restart_q;
  logic                         fly_valid_q;
  logic        [      PC_W-1:0] fly_pc_q;
  logic                         fly_written_q;
  logic        [      PC_W-1:0] npc_q;

  logic                         d_valid_q;
  instr_t                       d_instr_q;
  logic                         p_valid_q;
  instr_t                       p_instr_q;

  // Innermost loop in "inner", the enclosing one in "outer"; a push shifts
  // inner to outer, so the end compare never selects between entries.
  logic                         inner_valid_q;
  loop_entry_t                  inner_q;
  logic                         outer_valid_q;
  loop_entry_t                  outer_q;
  logic                         cmpw_prev_q;

  logic                         rd_pending_q;
  logic                         rd_valid_q;
  logic        [PROG_WIDTH-1:0] rd_data_q;

  // ------------------------------------------------------ program RAM
  logic        [      PC_W-1:0] read_pc;
  logic        [PROG_WIDTH-1:0] ram_rdata;

  elver_ram_1r1w #(
      .DEPTH(PROG_DEPTH),
      .WIDTH(PROG_WIDTH)
  ) u_prog_ram (
      .clk_i       (clk_i),
      .we_i        (prog.wr_en),
      .waddr_i     (prog.wr_addr),
      .wdata_i     (prog.wr_data),
      .raddr_i     (read_pc[PROG_AW-1:0]),
      .rdata_o     (ram_rdata),
      .test_mode_i (mtest.test_mode),
      .test_we_i   (mtest.we),
      .test_waddr_i(mtest.waddr),
      .test_wdata_i(mtest.wdata),
      .test_raddr_i(mtest.raddr),
      .test_rdata_o(mtest.rdata)
  );

  // A memory test overwrites the program: the maps stay clear, so that every
  // word counts as unwritten afterwards. The clear wins over a program write
  // in the first cycle of the test, whose RAM write the test port takes.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= '0;
      endloop_q <= '0;
    end else if (mem_test_i) begin
      written_q <= '0;
      endloop_q <= '0;
    end else if (prog.wr_en) begin
      written_q[prog.wr_addr] <= 1'b1;
      endloop_q[prog.wr_addr] <= prog.wr_data == ENDLOOP_WORD;
    end
  end

  // --------------------------------------------------------- predecode
  // A word never written, or the address past the last word, reads as zero so
  // that the RAM's unreset contents never reach the control logic.
  logic [PROG_WIDTH-1:0] word;
  logic [           3:0] major;
  logic [   FIELD_W-1:0] field;
  logic                  is_loop;
  logic [LOOP_OFS_W-1:0] loop_ofs;
  logic [LOOP_CNT_W-1:0] loop_count;
  logic                  fly_past_end;

  assign word = fly_written_q ? ram_rdata : '0;
  assign major = word[PROG_WIDTH-1-:4];
  assign field = word[FIELD_W-1:0];
  assign is_loop = word[PROG_WIDTH-1-:2] == LOOP_PREFIX;
  assign loop_ofs = word[LOOP_CNT_W+:LOOP_OFS_W];
  assign loop_count = word[LOOP_CNT_W-1:0];
  assign fly_past_end = fly_pc_q[PROG_AW];

  op_e  decoded_op;
  logic illegal;

  always_comb begin
    decoded_op = OP_BAD;
    illegal    = 1'b0;
    if (is_loop) begin
      decoded_op = OP_LOOP;
    end else begin
      case (major)
        MAJ_WAIT: begin
          decoded_op = OP_WAIT;
        end
        MAJ_WAIT_TRIG: begin
          decoded_op = OP_WAIT_TRIG;
        end
        MAJ_WAIT_TIME: begin
          decoded_op = OP_WAIT_TIME;
          illegal    = field[FIELD_W-1:FINE_W] != '0;
        end
        MAJ_SEL: begin
          decoded_op = OP_SEL;
          illegal = (field[FIELD_W-1:SRC_W] != '0) ||
              ((field[SRC_W-1:0] >= SRC_ILLEGAL_LO) && (field[SRC_W-1:0] <= SRC_ILLEGAL_HI));
        end
        MAJ_SAMPLE: begin
          decoded_op = OP_SAMPLE;
          illegal    = field[FIELD_W-1:1] != '0;
        end
        MAJ_DACW: begin
          decoded_op = OP_DACW;
          illegal    = (field & DACW_RSV_MASK) != '0;
        end
        MAJ_CMPW: begin
          decoded_op = OP_CMPW;
          illegal    = field[FIELD_W-1:SAMPLE_W] != '0;
        end
        MAJ_CMPW_HI: begin
          decoded_op = OP_CMPW_HI;
          illegal    = field[FIELD_W-1:SAMPLE_W] != '0;
        end
        MAJ_CTRL: begin
          illegal = field[FIELD_W-1:3] != '0;
          case (field[2:0])
            CTRL_HALT: decoded_op = OP_HALT;
            CTRL_TSTAMP: decoded_op = OP_TSTAMP;
            CTRL_CAL_OFF: decoded_op = OP_CAL_OFF;
            CTRL_CAL_ON: decoded_op = OP_CAL_ON;
            default: illegal = 1'b1;
          endcase
        end
        MAJ_ENDLOOP: begin
          // A fetched ENDLOOP is a structure error unless it is illegal.
          illegal = field != '0;
        end
        default: begin
          // 0x0 and 0xB
          illegal = 1'b1;
        end
      endcase
    end
  end

  // Loop checks. The end p+k must be an ENDLOOP word inside the memory and
  // strictly before the end of the loop it is nested in.
  logic [PC_W-1:0] loop_last;
  logic            loop_last_bad;
  logic            loop_full;
  logic            cmpw_bad;
  logic            struct_bad;
  logic            loop_ok;
  logic            loop_skip;

  assign loop_last = PC_W'(fly_pc_q[PROG_AW-1:0]) + PC_W'(loop_ofs);
  assign loop_last_bad = loop_last[PROG_AW] ||
      !endloop_q[loop_last[PROG_AW-1:0]] ||
      (inner_valid_q && (loop_last[PROG_AW-1:0] >= inner_q.last));
  assign loop_full = inner_valid_q && outer_valid_q;
  // CMPW_HI only directly after CMPW in fetch order, and nothing else there.
  assign cmpw_bad = (major == MAJ_CMPW_HI) ? !cmpw_prev_q : cmpw_prev_q;
  assign struct_bad = (major == MAJ_ENDLOOP) || (is_loop && loop_last_bad) || cmpw_bad;
  // is_loop implies a written word inside the memory, and LOOP is never
  // illegal: this is LOOP with no error, the only word that acts on the stack.
  assign loop_ok = is_loop && !loop_last_bad && !loop_full && !cmpw_prev_q;
  assign loop_skip = (loop_count == '0) || (loop_ofs == EMPTY_BODY_OFS);

  err_e decoded_err;

  always_comb begin
    if (fly_past_end) begin
      decoded_err = ERR_PC_OVERFLOW;
    end else if (!fly_written_q) begin
      decoded_err = ERR_UNWRITTEN;
    end else if (illegal) begin
      decoded_err = ERR_ILLEGAL;
    end else if (struct_bad) begin
      decoded_err = ERR_STRUCT;
    end else if (is_loop && loop_full) begin
      decoded_err = ERR_LOOP_DEPTH;
    end else begin
      decoded_err = ERR_NONE;
    end
  end

  instr_t fly_instr;

  always_comb begin
    fly_instr.op    = (decoded_err == ERR_ILLEGAL) ? OP_BAD : decoded_op;
    fly_instr.field = field;
    fly_instr.pc    = fly_pc_q;
    fly_instr.err   = decoded_err;
  end

  // ------------------------------------------------------ next address
  // What happens at the innermost end depends only on the stack registers,
  // so it is ready before the RAM word arrives; the word only decides whether
  // its successor address hits that end.
  logic [PC_W-1:0] inner_after;
  logic [PC_W-1:0] outer_after;
  logic            inner_more;
  logic            outer_more;
  logic            outer_hit;
  logic [PC_W-1:0] fold_pc;

  assign inner_after = PC_W'(inner_q.last) + PC_W'(1);
  assign outer_after = PC_W'(outer_q.last) + PC_W'(1);
  assign inner_more  = inner_q.remaining != '0;
  assign outer_more  = outer_q.remaining != '0;
  // Two ENDLOOPs in a row: the pop lands on the outer end in the same cycle.
  assign outer_hit   = outer_valid_q && (inner_after == PC_W'(outer_q.last));

  always_comb begin
    if (inner_more) begin
      fold_pc = PC_W'(inner_q.start);
    end else if (outer_hit && outer_more) begin
      fold_pc = PC_W'(outer_q.start);
    end else if (outer_hit) begin
      fold_pc = outer_after;
    end else begin
      fold_pc = inner_after;
    end
  end

  // Successor candidates of the word in flight: the sequential one (also for
  // every word with an error) and the one after a skipped loop.
  logic [PC_W-1:0] seq_pc;
  logic [PC_W-1:0] skip_pc;
  logic            seq_hit;
  logic            skip_hit;
  logic            fold;
  logic [PC_W-1:0] fly_next_pc;

  assign seq_pc   = fly_past_end ? fly_pc_q : fly_pc_q + PC_W'(1);
  assign skip_pc  = loop_last + PC_W'(1);
  assign seq_hit  = inner_valid_q && (seq_pc == PC_W'(inner_q.last));
  assign skip_hit = inner_valid_q && (skip_pc == PC_W'(inner_q.last));

  always_comb begin
    if (loop_ok && !loop_skip) begin
      // Push: the body start p+1 lies before the new and every active end.
      fold        = 1'b0;
      fly_next_pc = seq_pc;
    end else if (loop_ok) begin
      fold        = skip_hit;
      fly_next_pc = skip_hit ? fold_pc : skip_pc;
    end else begin
      fold        = seq_hit;
      fly_next_pc = seq_hit ? fold_pc : seq_pc;
    end
  end

  // --------------------------------------------------- flow control
  // Restart at PC 0: a flush restarts in its own cycle, so that word 0 is
  // read on the stop edge; reset, a program write and a host read restart
  // one cycle later, after the RAM and the maps have taken the write. A
  // memory test keeps everything dropped and restarts in the cycle after its
  // last one, when the read port is the fetch unit's again.
  logic            host_access;
  logic            drop;
  logic            start;
  logic            consume;
  logic [     1:0] held_after;
  logic            read_go;
  logic [PC_W-1:0] npc_d;

  assign host_access = prog.wr_en || prog.rd_req;
  assign drop = instr.flush || restart_q || host_access || mem_test_i;
  assign start = (instr.flush || restart_q) && !host_access && !mem_test_i;
  assign consume = instr.issue && d_valid_q;
  assign held_after = 2'(d_valid_q) + 2'(p_valid_q) + 2'(fly_valid_q) - 2'(consume);
  assign read_go = held_after <= 2'd1;
  assign npc_d = fly_valid_q ? fly_next_pc : npc_q;

  always_comb begin
    if (prog.rd_req) begin
      read_pc = PC_W'(prog.rd_addr);
    end else if (start) begin
      read_pc = PC_START;
    end else begin
      read_pc = npc_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restart_q     <= 1'b1;
      fly_valid_q   <= 1'b0;
      fly_pc_q      <= PC_START;
      fly_written_q <= 1'b0;
      npc_q         <= PC_START;
    end else begin
      restart_q     <= host_access || mem_test_i;
      fly_valid_q   <= drop ? start : read_go;
      fly_pc_q      <= read_pc;
      // A word read while the test port owns the RAM is the test's, never a
      // program word: a host read then returns zero.
      fly_written_q <= !mem_test_i && !read_pc[PROG_AW] && written_q[read_pc[PROG_AW-1:0]];
      npc_q         <= npc_d;
    end
  end

  // D and P keep fetch order: P only fills behind a held D, and D refills
  // from P before it takes the word in flight.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_instr_q <= '0;
      p_valid_q <= 1'b0;
      p_instr_q <= '0;
    end else if (drop) begin
      d_valid_q <= 1'b0;
      p_valid_q <= 1'b0;
    end else if (consume && p_valid_q) begin
      d_instr_q <= p_instr_q;
      p_valid_q <= fly_valid_q;
      p_instr_q <= fly_instr;
    end else if (consume || !d_valid_q) begin
      d_valid_q <= fly_valid_q;
      d_instr_q <= fly_instr;
    end else if (fly_valid_q) begin
      p_valid_q <= 1'b1;
      p_instr_q <= fly_instr;
    end
  end

  // Loop stack and CMPW pairing follow the words as they are fetched.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inner_valid_q <= 1'b0;
      inner_q       <= '0;
      outer_valid_q <= 1'b0;
      outer_q       <= '0;
      cmpw_prev_q   <= 1'b0;
    end else if (drop) begin
      inner_valid_q <= 1'b0;
      outer_valid_q <= 1'b0;
      cmpw_prev_q   <= 1'b0;
    end else if (fly_valid_q) begin
      cmpw_prev_q <= major == MAJ_CMPW;
      if (loop_ok && !loop_skip) begin
        inner_valid_q     <= 1'b1;
        inner_q.start     <= fly_pc_q[PROG_AW-1:0] + PROG_AW'(1);
        inner_q.last      <= loop_last[PROG_AW-1:0];
        inner_q.remaining <= loop_count - LOOP_CNT_W'(1);
        outer_valid_q     <= inner_valid_q;
        outer_q           <= inner_q;
      end else if (fold && inner_more) begin
        inner_q.remaining <= inner_q.remaining - LOOP_CNT_W'(1);
      end else if (fold && outer_hit && outer_more) begin
        inner_q.start     <= outer_q.start;
        inner_q.last      <= outer_q.last;
        inner_q.remaining <= outer_q.remaining - LOOP_CNT_W'(1);
        outer_valid_q     <= 1'b0;
      end else if (fold && outer_hit) begin
        inner_valid_q <= 1'b0;
        outer_valid_q <= 1'b0;
      end else if (fold) begin
        inner_valid_q <= outer_valid_q;
        inner_q       <= outer_q;
        outer_valid_q <= 1'b0;
      end
    end
  end

  // ------------------------------------------------------- host read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      rd_valid_q   <= 1'b0;
      rd_data_q    <= '0;
    end else begin
      rd_pending_q <= prog.rd_req;
      rd_valid_q   <= rd_pending_q;
      if (rd_pending_q) begin
        rd_data_q <= word;
      end
    end
  end

  assign prog.rd_valid = rd_valid_q;
  assign prog.rd_data  = rd_data_q;
  assign instr.valid   = d_valid_q;
  assign instr.instr   = d_instr_q;

endmodule
