// Unit bench of the sequencer fetch unit: programs loaded through the program
// port, a stub exec that issues and flushes, and an interpreter written from
// the elver-seq specification, sections 5, 6 and 7, that predicts every D
// word.
module tb_seq_fetch;
  import elver_pkg::*;

  localparam int unsigned CLK_HALF_PS = 10_172;
  localparam int unsigned SEED = 32'h5eed_fe7c;
  localparam longint unsigned WATCHDOG_CYCLES = 6_000_000;
  localparam int unsigned MAX_REPORTS = 8;
  localparam int unsigned RANDOM_PROGRAMS = 3000;
  // Interface timing: D holds word 0 in the second cycle after a flush and
  // within four cycles of a program write; a read is answered within four
  // cycles. The bench gives the idle prefetch four more cycles after a read
  // answer and after reset, for which the specification has no figure.
  localparam int unsigned FLUSH_SETTLE = 2;
  localparam int unsigned WRITE_SETTLE = 4;
  localparam int unsigned READ_ANSWER = 4;
  localparam int unsigned READ_SETTLE = READ_ANSWER + 4;
  localparam int unsigned RESET_SETTLE = 4;
  // A random program runs at most this many issues before the stub aborts.
  localparam int unsigned RUN_LIMIT = 3000;
  localparam int unsigned NO_LIMIT = 32'hffff_ffff;

  localparam logic [PROG_WIDTH-1:0] WORD_NOP = 24'h100000;
  localparam logic [PROG_WIDTH-1:0] WORD_HALT = 24'h900000;
  localparam logic [PROG_WIDTH-1:0] WORD_TSTAMP = 24'h900001;
  localparam logic [PROG_WIDTH-1:0] WORD_ENDLOOP = 24'hA00000;
  localparam logic [FIELD_W-1:0] FIELD_MASK = '1;
  localparam logic [PROG_WIDTH-1:0] DACW_RSV = 24'(FIELD_MASK) & ~((24'd1 << DAC_FRAME_LEN) - 24'd1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  elver_prog_if prog_bus ();
  elver_instr_if instr_bus ();
  elver_mtest_if #(
      .AW(PROG_AW),
      .DW(PROG_PHYS_W)
  ) mtest_bus ();

  // No memory test in this bench.
  assign mtest_bus.test_mode = 1'b0;
  assign mtest_bus.we = 1'b0;
  assign mtest_bus.waddr = '0;
  assign mtest_bus.wdata = '0;
  assign mtest_bus.raddr = '0;

  elver_seq_fetch dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .prog      (prog_bus.mem),
      .instr     (instr_bus.fetch),
      .mtest     (mtest_bus.ram),
      .mem_test_i(1'b0)
  );

  always #(CLK_HALF_PS) clk = ~clk;

  // ------------------------------------------------------------- encoders
  function automatic logic [PROG_WIDTH-1:0] enc_wait(int unsigned count);
    return {MAJ_WAIT, 20'(count)};
  endfunction

  function automatic logic [PROG_WIDTH-1:0] enc_loop(int unsigned count, int unsigned offset);
    return {LOOP_PREFIX, 6'(offset), 16'(count)};
  endfunction

  function automatic logic [PROG_WIDTH-1:0] enc_sel(int unsigned source);
    return {MAJ_SEL, 16'h0, 4'(source)};
  endfunction

  function automatic logic [PROG_WIDTH-1:0] enc_cmpw(int unsigned bound);
    return {MAJ_CMPW, 6'h0, 14'(bound)};
  endfunction

  function automatic logic [PROG_WIDTH-1:0] enc_cmpw_hi(int unsigned bound);
    return {MAJ_CMPW_HI, 6'h0, 14'(bound)};
  endfunction

  // --------------------------------------------------- instruction rules
  function automatic bit is_loop(logic [PROG_WIDTH-1:0] word);
    return word[23:22] == LOOP_PREFIX;
  endfunction

  function automatic logic [PROG_WIDTH-1:0] reserved_mask(logic [PROG_WIDTH-1:0] word);
    if (is_loop(word)) return '0;
    case (word[23:20])
      MAJ_WAIT_TIME: return 24'h0F0000;
      MAJ_SEL: return 24'h0FFFF0;
      MAJ_SAMPLE: return 24'h0FFFFE;
      MAJ_DACW: return DACW_RSV;
      MAJ_CMPW, MAJ_CMPW_HI: return 24'h0FC000;
      MAJ_CTRL: return 24'h0FFFF8;
      MAJ_ENDLOOP: return 24'h0FFFFF;
      default: return '0;
    endcase
  endfunction

  function automatic bit word_illegal(logic [PROG_WIDTH-1:0] word);
    if (is_loop(word)) return 1'b0;
    if (word[23:20] == MAJ_ILLEGAL0 || word[23:20] == MAJ_ILLEGALB) return 1'b1;
    if ((word & reserved_mask(word)) != 0) return 1'b1;
    if (word[23:20] == MAJ_SEL && word[3:0] >= 4'd12 && word[3:0] <= 4'd14) return 1'b1;
    if (word[23:20] == MAJ_CTRL && word[2:0] >= 3'd4) return 1'b1;
    return 1'b0;
  endfunction

  function automatic op_e op_of(logic [PROG_WIDTH-1:0] word);
    if (is_loop(word)) return OP_LOOP;
    case (word[23:20])
      MAJ_WAIT: return OP_WAIT;
      MAJ_WAIT_TRIG: return OP_WAIT_TRIG;
      MAJ_WAIT_TIME: return OP_WAIT_TIME;
      MAJ_SEL: return OP_SEL;
      MAJ_SAMPLE: return OP_SAMPLE;
      MAJ_DACW: return OP_DACW;
      MAJ_CMPW: return OP_CMPW;
      MAJ_CMPW_HI: return OP_CMPW_HI;
      MAJ_CTRL: begin
        case (word[2:0])
          CTRL_HALT: return OP_HALT;
          CTRL_TSTAMP: return OP_TSTAMP;
          CTRL_CAL_OFF: return OP_CAL_OFF;
          CTRL_CAL_ON: return OP_CAL_ON;
          default: return OP_BAD;
        endcase
      end
      default: return OP_BAD;
    endcase
  endfunction

  // ------------------------------------------- program memory reference
  logic [PROG_WIDTH-1:0] ref_word[PROG_DEPTH];
  bit ref_written[PROG_DEPTH];

  // The ENDLOOP map counts only the exact legal word.
  function automatic bit endloop_at(int unsigned addr);
    return ref_written[addr] && ref_word[addr] == WORD_ENDLOOP;
  endfunction

  // ------------------------------------------------------------ walker
  // Fetch order from the specification: the word at walk_pc is the next one
  // in D; loops fold at their ends without ever presenting an ENDLOOP.
  int unsigned walk_pc;
  int unsigned walk_depth;
  int unsigned loop_start[LOOP_LEVELS];
  int unsigned loop_end[LOOP_LEVELS];
  int unsigned loop_left[LOOP_LEVELS];
  bit walk_after_cmpw;

  // Constructs reached, so that an unreached one fails the bench.
  int unsigned seen_double_end = 0;
  int unsigned seen_skip_to_end = 0;
  int unsigned seen_empty_body = 0;
  int unsigned seen_cmpw_across = 0;
  int unsigned seen_count_one = 0;
  int unsigned seen_big_count = 0;
  int unsigned seen_err[7];
  int unsigned seen_halt = 0;
  int unsigned seen_restart = 0;
  int unsigned seen_abort = 0;
  int unsigned seen_reads = 0;
  int unsigned seen_unwritten_read = 0;

  function automatic void walk_reset();
    walk_pc = 0;
    walk_depth = 0;
    walk_after_cmpw = 1'b0;
  endfunction

  function automatic bit breaks_structure(logic [PROG_WIDTH-1:0] word);
    int unsigned end_addr;
    if (walk_after_cmpw != (!is_loop(word) && word[23:20] == MAJ_CMPW_HI)) return 1'b1;
    if (word == WORD_ENDLOOP) return 1'b1;
    if (is_loop(word)) begin
      end_addr = walk_pc + word[21:16];
      if (end_addr > PROG_DEPTH - 1) return 1'b1;
      if (!endloop_at(end_addr)) return 1'b1;
      if (walk_depth > 0 && end_addr >= loop_end[walk_depth-1]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic instr_t walk_expect();
    instr_t expected;
    logic [PROG_WIDTH-1:0] word;
    expected.pc = PC_W'(walk_pc);
    expected.op = OP_BAD;
    expected.field = '0;
    if (walk_pc >= PROG_DEPTH) begin
      expected.err = ERR_PC_OVERFLOW;
      return expected;
    end
    word = ref_word[walk_pc];
    expected.op = op_of(word);
    expected.field = word[FIELD_W-1:0];
    if (!ref_written[walk_pc]) expected.err = ERR_UNWRITTEN;
    else if (word_illegal(word)) expected.err = ERR_ILLEGAL;
    else if (breaks_structure(word)) expected.err = ERR_STRUCT;
    else if (is_loop(word) && walk_depth == LOOP_LEVELS) expected.err = ERR_LOOP_DEPTH;
    else expected.err = ERR_NONE;
    return expected;
  endfunction

  // The word at walk_pc issued: move to the next word in fetch order.
  function automatic void walk_advance();
    logic [PROG_WIDTH-1:0] word;
    int unsigned next_pc;
    int unsigned offset;
    int unsigned count;
    bit popped;
    word = ref_word[walk_pc];
    walk_after_cmpw = !is_loop(word) && word[23:20] == MAJ_CMPW;
    next_pc = walk_pc + 1;
    if (is_loop(word)) begin
      offset = word[21:16];
      count  = word[15:0];
      if (count == 1) seen_count_one++;
      if (count > 255) seen_big_count++;
      if (offset == 1) seen_empty_body++;
      if (count == 0 || offset == 1) begin
        next_pc = walk_pc + offset + 1;
        if (walk_depth > 0 && next_pc == loop_end[walk_depth-1]) seen_skip_to_end++;
      end else begin
        loop_start[walk_depth] = walk_pc + 1;
        loop_end[walk_depth]   = walk_pc + offset;
        loop_left[walk_depth]  = count;
        walk_depth++;
      end
    end
    popped = 1'b0;
    while (walk_depth > 0 && next_pc == loop_end[walk_depth-1]) begin
      if (popped) seen_double_end++;
      if (loop_left[walk_depth-1] > 1) begin
        loop_left[walk_depth-1]--;
        next_pc = loop_start[walk_depth-1];
        break;
      end
      walk_depth--;
      next_pc++;
      popped = 1'b1;
    end
    if (walk_after_cmpw && popped && next_pc < PROG_DEPTH && ref_written[next_pc] &&
        ref_word[next_pc][23:20] == MAJ_CMPW_HI)
      seen_cmpw_across++;
    walk_pc = next_pc;
  endfunction

  // ------------------------------------------------------------ stub exec
  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  string program_name = "";
  bit stub_running = 1'b0;
  bit hold_mode = 1'b0;
  int unsigned hold_left = 0;
  int unsigned issues_in_run = 0;
  int unsigned abort_after = NO_LIMIT;
  longint unsigned ready_at = 0;
  longint unsigned last_stop = 0;
  instr_t last_stop_entry;
  bit read_pending = 1'b0;
  longint unsigned read_cycle = 0;
  logic [PROG_WIDTH-1:0] read_expect;
  int unsigned read_addr = 0;

  logic drv_wr_en, drv_rd_req, drv_issue, drv_flush;
  logic [PROG_AW-1:0] drv_wr_addr, drv_rd_addr;
  logic [PROG_WIDTH-1:0] drv_wr_data;

  function automatic string entry_text(instr_t entry);
    return $sformatf("{op %s field %05h pc %0d err %s}", entry.op.name(), entry.field, entry.pc,
                     entry.err.name());
  endfunction

  function automatic void dump_program();
    string text;
    text = "";
    for (int i = 0; i < PROG_DEPTH; i++)
    if (ref_written[i]) text = {text, $sformatf(" %0d:%06h", i, ref_word[i])};
    $display("  program %s, written words:%s", program_name, text);
  endfunction

  task automatic fail(string what);
    mismatches++;
    $display("FAIL tb_seq_fetch: cycle %0d: program %s: %s", cycle, program_name, what);
    if (mismatches == 1) dump_program();
    if (mismatches >= MAX_REPORTS) $fatal(1, "FAIL tb_seq_fetch: too many mismatches");
  endtask

  // Fields of a word with an error are not defined; its pc and err are.
  task automatic compare_d(string phase);
    instr_t expected;
    instr_t actual;
    expected = walk_expect();
    actual   = instr_bus.instr;
    if (actual.err !== expected.err || actual.pc !== expected.pc ||
        (expected.err == ERR_NONE && (actual.op !== expected.op || actual.field !== expected.field)))
      fail($sformatf("%s: D %s, expected %s", phase, entry_text(actual), entry_text(expected)));
  endtask

  task automatic check_outputs();
    if (stub_running) begin
      if (instr_bus.valid !== 1'b1)
        fail($sformatf("fetch bubble: valid low while running, next %s", entry_text(walk_expect())
             ));
      else compare_d("running");
    end else if (cycle >= ready_at) begin
      if (instr_bus.valid !== 1'b1) fail("idle: D not valid with word 0");
      else compare_d("idle");
    end
    if (prog_bus.rd_valid === 1'b1) begin
      if (!read_pending || cycle == read_cycle) fail("rd_valid without a read request");
      else if (prog_bus.rd_data !== read_expect)
        fail($sformatf(
             "read of word %0d: %06h, expected %06h", read_addr, prog_bus.rd_data, read_expect));
      read_pending = 1'b0;
    end else if (read_pending && cycle >= read_cycle + READ_ANSWER) begin
      fail($sformatf("no rd_valid within %0d cycles of the read request", READ_ANSWER));
      read_pending = 1'b0;
    end
  endtask

  function automatic void clear_drive();
    drv_wr_en   = 1'b0;
    drv_wr_addr = PROG_AW'($urandom);
    drv_wr_data = PROG_WIDTH'($urandom);
    drv_rd_req  = 1'b0;
    drv_issue   = 1'b0;
    drv_flush   = 1'b0;
  endfunction

  function automatic longint unsigned later(longint unsigned first, longint unsigned second);
    return first > second ? first : second;
  endfunction

  // The interface follows the drive variables; the outputs are checked in
  // the middle of each cycle and the reference takes every rising edge, so
  // the sequences below only set drive variables and wait for edges.
  assign prog_bus.wr_en   = drv_wr_en;
  assign prog_bus.wr_addr = drv_wr_addr;
  assign prog_bus.wr_data = drv_wr_data;
  assign prog_bus.rd_req  = drv_rd_req;
  assign prog_bus.rd_addr = drv_rd_addr;
  assign instr_bus.issue  = drv_issue;
  assign instr_bus.flush  = drv_flush;

  always @(negedge clk) if (rst_n) check_outputs();

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PROG_DEPTH; i++) ref_written[i] = 1'b0;
      stub_running = 1'b0;
      read_pending = 1'b0;
      walk_reset();
      ready_at = cycle + 1 + RESET_SETTLE;
    end else begin
      if (drv_wr_en) begin
        ref_word[drv_wr_addr] = drv_wr_data;
        ref_written[drv_wr_addr] = 1'b1;
        ready_at = later(ready_at, cycle + WRITE_SETTLE);
      end
      if (drv_issue) begin
        walk_advance();
        issues_in_run++;
      end
      if (drv_flush) begin
        stub_running = 1'b0;
        walk_reset();
        last_stop = cycle;
        ready_at  = later(ready_at, cycle + FLUSH_SETTLE);
      end
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_seq_fetch: cycle %0d: watchdog", cycle);
  end

  task automatic tick();
    @(posedge clk);
    #1;
    clear_drive();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle($urandom_range(3, 1));
    rst_n = 1'b1;
  endtask

  task automatic write_word(int unsigned addr, logic [PROG_WIDTH-1:0] word);
    drv_wr_en   = 1'b1;
    drv_wr_addr = PROG_AW'(addr);
    drv_wr_data = word;
    tick();
  endtask

  task automatic read_word(int unsigned addr);
    drv_rd_req = 1'b1;
    drv_rd_addr = PROG_AW'(addr);
    read_pending = 1'b1;
    read_cycle = cycle;
    read_addr = addr;
    read_expect = ref_written[addr] ? ref_word[addr] : '0;
    seen_reads++;
    if (!ref_written[addr]) seen_unwritten_read++;
    ready_at = later(ready_at, cycle + READ_SETTLE);
    tick();
    while (read_pending) tick();
  endtask

  task automatic wait_ready();
    while (cycle < ready_at) tick();
  endtask

  // One run from word 0: issue (after a random hold in the second pass)
  // until the stub meets a HALT or a word with an error, or aborts.
  task automatic run_once();
    instr_t expected;
    stub_running = 1'b1;
    issues_in_run = 0;
    hold_left = hold_mode ? $urandom_range(3, 0) : 0;
    while (stub_running) begin
      expected = walk_expect();
      if (issues_in_run >= abort_after) begin
        drv_flush = 1'b1;
        seen_abort++;
      end else if (hold_left > 0) begin
        hold_left--;
      end else if (expected.err != ERR_NONE || expected.op == OP_HALT) begin
        drv_flush = 1'b1;
        last_stop_entry = expected;
        if (expected.err != ERR_NONE) seen_err[expected.err]++;
        else seen_halt++;
      end else begin
        drv_issue = 1'b1;
        hold_left = hold_mode ? $urandom_range(3, 0) : 0;
      end
      tick();
    end
  endtask

  // ------------------------------------------------------------ programs
  logic [PROG_WIDTH-1:0] prog_word[PROG_DEPTH];
  bit prog_use[PROG_DEPTH];
  int unsigned gen_len;

  function automatic void prog_clear();
    for (int i = 0; i < PROG_DEPTH; i++) begin
      prog_word[i] = '0;
      prog_use[i]  = 1'b0;
    end
    gen_len = 0;
  endfunction

  function automatic void emit(logic [PROG_WIDTH-1:0] word);
    if (gen_len < PROG_DEPTH) begin
      prog_word[gen_len] = word;
      prog_use[gen_len]  = 1'b1;
    end
    gen_len++;
  endfunction

  // Loads the program words (ascending or shuffled), reads a few back, runs
  // it once or twice, and waits for the idle prefetch after the stop.
  task automatic load_and_run(string name, bit reset_first, int unsigned limit,
                              int unsigned expected_issues = NO_LIMIT);
    int unsigned order  [$];
    int unsigned chosen;
    program_name = name;
    if (reset_first) do_reset();
    for (int i = 0; i < PROG_DEPTH; i++) if (prog_use[i]) order.push_back(i);
    if ($urandom_range(9, 0) < 3) order.shuffle();
    foreach (order[i]) begin
      write_word(order[i], prog_word[order[i]]);
      idle($urandom_range(9, 0) < 8 ? $urandom_range(3, 1) : $urandom_range(12, 4));
    end
    wait_ready();
    repeat ($urandom_range(
        2, 0
    )) begin
      chosen = $urandom_range(PROG_DEPTH - 1, 0);
      read_word(chosen);
      idle($urandom_range(2, 0));
    end
    wait_ready();
    idle($urandom_range(2, 0));
    abort_after = limit;
    run_once();
    if (expected_issues != NO_LIMIT && issues_in_run != expected_issues)
      fail($sformatf("%0d instructions issued, expected %0d", issues_in_run, expected_issues));
    // RUN again at the first cycle it is accepted: word 0 must be in D.
    idle(1);
    if ($urandom_range(9, 0) < 3) begin
      seen_restart++;
      run_once();
      idle(1);
    end
    wait_ready();
    idle(1);
  endtask

  task automatic expect_stop(err_e err, int unsigned pc);
    if (last_stop_entry.err != err || last_stop_entry.pc != pc)
      fail($sformatf(
           "stopped with %s at %0d, expected %s at %0d",
           last_stop_entry.err.name(),
           last_stop_entry.pc,
           err.name(),
           pc
           ));
  endtask

  // A directed program: words written from first_addr on, and the stop the
  // specification gives for it.
  class DirectedProgram;
    string name;
    logic [PROG_WIDTH-1:0] words[$];
    int unsigned first_addr;
    err_e stop_err;
    int unsigned stop_pc;
    bit reset_first;
    int unsigned issues;
  endclass

  DirectedProgram directed_list[$];

  function automatic void add(string name, logic [PROG_WIDTH-1:0] words[$], err_e stop_err,
                              int unsigned stop_pc, bit reset_first = 1'b1,
                              int unsigned issues = NO_LIMIT, int unsigned first_addr = 0);
    DirectedProgram entry;
    entry = new;
    entry.name = name;
    entry.words = words;
    entry.first_addr = first_addr;
    entry.stop_err = stop_err;
    entry.stop_pc = stop_pc;
    entry.reset_first = reset_first;
    entry.issues = issues;
    directed_list.push_back(entry);
  endfunction

  // ------------------------------------------------------------ directed
  function automatic void build_directed();
    logic [PROG_WIDTH-1:0] mask;
    logic [PROG_WIDTH-1:0] base;
    logic [PROG_WIDTH-1:0] words[$];
    add("all_kinds",
        '{
            WORD_NOP,
            enc_wait(5),
            enc_sel(3),
            enc_sel(9),
            enc_sel(15),
            24'h500000,
            24'h500001,
            24'h60ffff,
            24'h900003,
            24'h900002,
            WORD_TSTAMP,
            24'h2fffff,
            24'h20000a,
            24'h30ffff,
            enc_cmpw(100),
            enc_cmpw_hi(16383),
            enc_wait(20'hfffff),
            WORD_HALT
        },
        ERR_NONE, 17, 1'b1, 17);
    // The nest of the specification's loop example: 9 cycles.
    add("nest_2x3",
        '{enc_loop(2, 4), enc_loop(3, 2), WORD_NOP, WORD_ENDLOOP, WORD_ENDLOOP, WORD_HALT},
        ERR_NONE, 5, 1'b1, 9);
    add("loop_zero", '{enc_loop(0, 2), WORD_NOP, WORD_ENDLOOP, WORD_HALT}, ERR_NONE, 3, 1'b1, 1);
    add("loop_one", '{enc_loop(1, 3), enc_wait(1), enc_wait(2), WORD_ENDLOOP, WORD_HALT}, ERR_NONE,
        4, 1'b1, 3);
    add("loop_large", '{WORD_NOP, enc_loop(65535, 2), WORD_NOP, WORD_ENDLOOP, WORD_HALT}, ERR_NONE,
        4, 1'b1, 2 + 65535);
    add("nest_large",
        '{
            enc_loop(300, 5),
            enc_loop(200, 3),
            WORD_NOP,
            enc_wait(3),
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_NONE, 6, 1'b1, 1 + 300 * (1 + 200 * 2));
    add("empty_body", '{enc_loop(5, 1), WORD_ENDLOOP, WORD_HALT}, ERR_NONE, 2, 1'b1, 1);
    add("empty_body_zero", '{enc_loop(0, 1), WORD_ENDLOOP, WORD_HALT}, ERR_NONE, 2, 1'b1, 1);
    add("empty_at_outer_end",
        '{enc_loop(2, 3), enc_loop(7, 1), WORD_ENDLOOP, WORD_ENDLOOP, WORD_HALT}, ERR_NONE, 4, 1'b1,
        3);
    add("skip_to_outer_end",
        '{
            enc_loop(3, 5),
            WORD_NOP,
            enc_loop(0, 2),
            enc_wait(9),
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_NONE, 6, 1'b1, 7);
    add("two_inner_loops",
        '{
            enc_loop(2, 7),
            enc_loop(2, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            enc_loop(3, 2),
            enc_wait(1),
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_NONE, 8, 1'b1, 1 + 2 * (2 + 2 + 3));
    add("cmpw_across_end",
        '{enc_loop(1, 3), WORD_NOP, enc_cmpw(1), WORD_ENDLOOP, enc_cmpw_hi(2), WORD_HALT}, ERR_NONE,
        5, 1'b1, 4);
    add("cmpw_across_redirect",
        '{enc_loop(2, 3), WORD_NOP, enc_cmpw(1), WORD_ENDLOOP, enc_cmpw_hi(2), WORD_HALT},
        ERR_STRUCT, 1);
    add("cmpw_across_skip",
        '{enc_loop(0, 3), WORD_NOP, enc_cmpw(1), WORD_ENDLOOP, enc_cmpw_hi(2), WORD_HALT},
        ERR_STRUCT, 4);
    add("halt_then_garbage", '{WORD_NOP, WORD_HALT, 24'h000000, 24'hB00000, WORD_ENDLOOP}, ERR_NONE,
        1);
    // Errors and their priority.
    words.delete();
    for (int i = 0; i < PROG_DEPTH; i++) words.push_back(WORD_NOP);
    add("pc_overflow", words, ERR_PC_OVERFLOW, 64, 1'b1, 64);
    words.delete();
    for (int i = 0; i < PROG_DEPTH - 1; i++) words.push_back(WORD_NOP);
    words.push_back(enc_cmpw(0));
    add("cmpw_at_last_word", words, ERR_PC_OVERFLOW, 64);
    words.delete();
    for (int i = 0; i < 61; i++) words.push_back(WORD_NOP);
    words.push_back(enc_loop(2, 2));
    words.push_back(WORD_NOP);
    words.push_back(WORD_ENDLOOP);
    add("loop_to_overflow", words, ERR_PC_OVERFLOW, 64);
    words.delete();
    for (int i = 0; i < 61; i++) words.push_back(WORD_NOP);
    words.push_back(enc_loop(0, 2));
    words.push_back(WORD_HALT);
    words.push_back(WORD_ENDLOOP);
    add("skip_to_overflow", words, ERR_PC_OVERFLOW, 64);
    add("unwritten_next", '{WORD_NOP}, ERR_UNWRITTEN, 1);
    add("unwritten_after_cmpw", '{enc_cmpw(0)}, ERR_UNWRITTEN, 1);
    words.delete();
    add("unwritten_word0", words, ERR_UNWRITTEN, 0);
    // A reset forgets the written map, whatever the RAM holds.
    add("before_reset", '{WORD_NOP, WORD_HALT}, ERR_NONE, 1);
    add("after_reset", words, ERR_UNWRITTEN, 0);
    add("illegal_before_reset", '{WORD_NOP, 24'hB00000, WORD_HALT}, ERR_ILLEGAL, 1);
    add("unwritten_over_illegal", '{WORD_NOP}, ERR_UNWRITTEN, 1);
    // Every reserved bit of every instruction, and every illegal value.
    for (int major = 0; major < 16; major++) begin
      base = {4'(major), 20'h0};
      mask = reserved_mask(base);
      for (int bit_index = 0; bit_index < FIELD_W; bit_index++) begin
        if (!mask[bit_index]) continue;
        words.delete();
        words.push_back(major == MAJ_CMPW_HI ? enc_cmpw(0) : WORD_NOP);
        words.push_back(base | (24'd1 << bit_index));
        words.push_back(WORD_HALT);
        add($sformatf("reserved_%x_%0d", major, bit_index), words, ERR_ILLEGAL, 1, 1'b0);
      end
    end
    for (int source = 12; source <= 14; source++)
    add($sformatf("sel_source_%0d", source), '{WORD_NOP, enc_sel(source), WORD_HALT}, ERR_ILLEGAL,
        1, 1'b0);
    for (int op = 4; op <= 7; op++)
    add($sformatf("ctrl_op_%0d", op), '{WORD_NOP, {MAJ_CTRL, 17'h0, 3'(op)}, WORD_HALT},
        ERR_ILLEGAL, 1, 1'b0);
    add("zero_word", '{WORD_NOP, 24'h000000, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    add("major_0", '{WORD_NOP, 24'h012345, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    add("major_b", '{24'hB00000, WORD_HALT}, ERR_ILLEGAL, 0, 1'b0);
    add("major_b_field", '{WORD_NOP, 24'hBFFFFF, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    add("lone_illegal_hi", '{WORD_NOP, 24'h8FC000, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    add("illegal_after_cmpw", '{enc_cmpw(5), 24'hB00000, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    add("endloop_rsv_fetched", '{WORD_NOP, 24'hA00001, WORD_HALT}, ERR_ILLEGAL, 1, 1'b0);
    // Structure.
    add("endloop_map_rsv", '{enc_loop(2, 2), WORD_NOP, 24'hA00001, WORD_HALT}, ERR_STRUCT, 0, 1'b0);
    add("endloop_map_rsv_zero", '{enc_loop(0, 2), WORD_NOP, 24'hA80000, WORD_HALT}, ERR_STRUCT, 0,
        1'b0);
    add("loop_offset_0", '{enc_loop(2, 0), WORD_HALT}, ERR_STRUCT, 0, 1'b0);
    add("loop_end_not_endloop", '{enc_loop(2, 2), WORD_NOP, WORD_NOP, WORD_HALT}, ERR_STRUCT, 0,
        1'b0);
    add("loop_end_unwritten", '{enc_loop(2, 5), WORD_NOP, WORD_HALT}, ERR_STRUCT, 0, 1'b1);
    add("loop_end_past_63", '{WORD_NOP, enc_loop(1, 63), WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    add("inner_end_equal", '{enc_loop(2, 3), enc_loop(2, 2), WORD_NOP, WORD_ENDLOOP, WORD_HALT},
        ERR_STRUCT, 1, 1'b0);
    add("inner_end_beyond",
        '{enc_loop(2, 3), enc_loop(2, 3), WORD_NOP, WORD_ENDLOOP, WORD_ENDLOOP, WORD_HALT},
        ERR_STRUCT, 1, 1'b0);
    add("inner_skip_beyond",
        '{enc_loop(2, 3), enc_loop(0, 3), WORD_NOP, WORD_ENDLOOP, WORD_ENDLOOP, WORD_HALT},
        ERR_STRUCT, 1, 1'b0);
    add("endloop_fetched", '{WORD_NOP, WORD_ENDLOOP, WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    add("lone_cmpw_hi", '{WORD_NOP, enc_cmpw_hi(3), WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    add("cmpw_then_nop", '{enc_cmpw(3), WORD_NOP, WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    add("cmpw_then_halt", '{enc_cmpw(3), WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    add("cmpw_then_cmpw", '{enc_cmpw(3), enc_cmpw(4), enc_cmpw_hi(5), WORD_HALT}, ERR_STRUCT, 1,
        1'b0);
    add("cmpw_then_loop", '{enc_cmpw(3), enc_loop(1, 2), WORD_NOP, WORD_ENDLOOP, WORD_HALT},
        ERR_STRUCT, 1, 1'b0);
    add("cmpw_then_endloop", '{enc_cmpw(3), WORD_ENDLOOP, WORD_HALT}, ERR_STRUCT, 1, 1'b0);
    // The map follows overwrites of the end word.
    add("map_set", '{enc_loop(2, 2), WORD_NOP, WORD_ENDLOOP, WORD_HALT}, ERR_NONE, 3);
    add("map_overwritten", '{WORD_NOP}, ERR_STRUCT, 0, 1'b0, NO_LIMIT, 2);
    add("map_restored", '{WORD_ENDLOOP}, ERR_NONE, 3, 1'b0, NO_LIMIT, 2);
    // Depth.
    add("third_level",
        '{
            enc_loop(2, 6),
            enc_loop(2, 4),
            enc_loop(2, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_LOOP_DEPTH, 2, 1'b0);
    add("third_level_zero",
        '{
            enc_loop(2, 6),
            enc_loop(2, 4),
            enc_loop(0, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_LOOP_DEPTH, 2, 1'b0);
    add("third_level_empty",
        '{
            enc_loop(2, 5),
            enc_loop(2, 3),
            enc_loop(4, 1),
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_LOOP_DEPTH, 2, 1'b0);
    add("third_level_bad_end",
        '{
            enc_loop(2, 6),
            enc_loop(2, 4),
            enc_loop(2, 3),
            WORD_NOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_STRUCT, 2, 1'b0);
    add("third_level_later",
        '{
            enc_loop(1, 7),
            enc_loop(2, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            enc_loop(1, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            enc_loop(1, 8),
            enc_loop(1, 6),
            enc_loop(2, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            enc_loop(3, 2),
            WORD_NOP,
            WORD_ENDLOOP,
            WORD_ENDLOOP,
            WORD_HALT
        },
        ERR_LOOP_DEPTH, 10, 1'b0);
  endfunction

  task automatic directed_programs();
    foreach (directed_list[index]) begin
      prog_clear();
      foreach (directed_list[index].words[i]) begin
        prog_word[directed_list[index].first_addr+i] = directed_list[index].words[i];
        prog_use[directed_list[index].first_addr+i]  = 1'b1;
      end
      load_and_run(directed_list[index].name, directed_list[index].reset_first, NO_LIMIT,
                   directed_list[index].issues);
      expect_stop(directed_list[index].stop_err, directed_list[index].stop_pc);
    end
  endtask

  // -------------------------------------------------------------- random
  function automatic logic [PROG_WIDTH-1:0] rand_simple();
    case ($urandom_range(
        9, 0
    ))
      0: return enc_wait($urandom_range(20, 0));
      1: return enc_wait($urandom);
      2: return {MAJ_WAIT_TRIG, 20'($urandom)};
      3: return {MAJ_WAIT_TIME, 4'h0, 16'($urandom)};
      4: return enc_sel($urandom_range(9, 0) < 8 ? $urandom_range(11, 0) : 15);
      5: return {MAJ_SAMPLE, 19'h0, 1'($urandom)};
      6: return {MAJ_DACW, 4'h0, 16'($urandom)};
      7: return WORD_TSTAMP;
      8: return {MAJ_CTRL, 17'h0, 3'($urandom_range(3, 2))};
      default: return WORD_NOP;
    endcase
  endfunction

  function automatic int unsigned rand_count(int unsigned depth);
    int unsigned pick;
    pick = $urandom_range(99, 0);
    if (pick < 15) return 0;
    if (pick < 35) return 1;
    if (pick < 75) return $urandom_range(4, 2);
    if (pick < 92 || depth > 0) return $urandom_range(40, 5);
    return $urandom_range(65535, 41);
  endfunction

  function automatic void gen_loop(int unsigned depth, int unsigned room);
    int unsigned at;
    int unsigned body;
    at = gen_len;
    emit('0);
    body = (room > 2) ? $urandom_range(room - 2, 0) : 0;
    if ($urandom_range(5, 0) == 0) body = 0;
    gen_block(depth + 1, body);
    if (at < PROG_DEPTH) prog_word[at] = enc_loop(rand_count(depth), gen_len - at);
    emit(WORD_ENDLOOP);
  endfunction

  // A CMPW as the last body word, its CMPW_HI after the ENDLOOP.
  function automatic void gen_cmpw_across();
    int unsigned at;
    at = gen_len;
    emit('0);
    repeat ($urandom_range(2, 0)) emit(rand_simple());
    emit(enc_cmpw($urandom));
    if (at < PROG_DEPTH) prog_word[at] = enc_loop($urandom_range(2, 0), gen_len - at);
    emit(WORD_ENDLOOP);
    emit(enc_cmpw_hi($urandom));
  endfunction

  function automatic void gen_block(int unsigned depth, int unsigned words);
    int unsigned stop_at;
    int unsigned pick;
    stop_at = gen_len + words;
    while (gen_len < stop_at) begin
      pick = $urandom_range(99, 0);
      if (pick < 40 || stop_at - gen_len < 3) emit(rand_simple());
      else if (pick < 50) begin
        emit(enc_cmpw($urandom));
        emit(enc_cmpw_hi($urandom));
      end else if (pick < 80) begin
        // Inside two loops a LOOP is rare: it is the LOOP_DEPTH error.
        if (depth < LOOP_LEVELS || pick >= 78) gen_loop(depth, stop_at - gen_len);
        else emit(rand_simple());
      end else if (pick < 90 && depth < LOOP_LEVELS && stop_at - gen_len >= 5) gen_cmpw_across();
      else if (pick < 95) emit(rand_simple());
      else break;
    end
  endfunction

  // A legal word of the generator made illegal, or a structure broken.
  function automatic void mutate();
    int unsigned addr;
    logic [PROG_WIDTH-1:0] mask;
    int unsigned bit_index;
    addr = $urandom_range((gen_len < PROG_DEPTH ? gen_len : PROG_DEPTH) - 1, 0);
    case ($urandom_range(
        7, 0
    ))
      0: prog_word[addr] = PROG_WIDTH'($urandom);
      1: begin
        mask = reserved_mask(prog_word[addr]);
        if (mask != 0) begin
          do bit_index = $urandom_range(FIELD_W - 1, 0); while (!mask[bit_index]);
          prog_word[addr][bit_index] = 1'b1;
        end else if (is_loop(prog_word[addr])) begin
          prog_word[addr][21:16] = prog_word[addr][21:16] + 6'($urandom_range(2, 0)) - 6'd1;
        end
      end
      2: begin
        case ($urandom_range(
            3, 0
        ))
          0: prog_word[addr] = enc_sel($urandom_range(14, 12));
          1: prog_word[addr] = {MAJ_CTRL, 17'h0, 3'($urandom_range(7, 4))};
          2: prog_word[addr] = {MAJ_ILLEGAL0, 20'($urandom_range(3, 0))};
          default: prog_word[addr] = {MAJ_ILLEGALB, 20'($urandom)};
        endcase
      end
      3: prog_word[addr] = $urandom_range(1, 0) ? enc_cmpw_hi($urandom) : enc_cmpw($urandom);
      4: prog_word[addr] = WORD_ENDLOOP;
      5: prog_use[addr] = 1'b0;
      6: begin
        // No HALT: the program runs past the last word or into old words.
        for (int i = 0; i < PROG_DEPTH; i++) if (prog_word[i] == WORD_HALT) prog_word[i] = WORD_NOP;
        if ($urandom_range(1, 0))
          for (int i = gen_len; i < PROG_DEPTH; i++) begin
            prog_word[i] = WORD_NOP;
            prog_use[i]  = 1'b1;
          end
      end
      default: prog_word[addr] = enc_loop(rand_count(0), $urandom_range(63, 0));
    endcase
  endfunction

  task automatic random_programs(int unsigned count);
    int unsigned limit;
    for (int index = 0; index < count; index++) begin
      prog_clear();
      gen_block(0, $urandom_range(PROG_DEPTH - 2, 1));
      if ($urandom_range(9, 0) != 0) emit(WORD_HALT);
      repeat ($urandom_range(3, 0)) emit(PROG_WIDTH'($urandom));
      if ($urandom_range(9, 0) < 4) repeat ($urandom_range(2, 1)) mutate();
      limit = ($urandom_range(9, 0) == 0) ? $urandom_range(40, 0) : RUN_LIMIT;
      load_and_run($sformatf("random_%0d_pass%0d", index, hold_mode), $urandom_range(9, 0) < 3,
                   limit);
    end
  endtask

  task automatic require_seen(string what, int unsigned count);
    if (count == 0) fail($sformatf("never reached: %s", what));
  endtask

  initial begin
    process self_process;
    self_process = process::self();
    self_process.srandom(SEED);
    clear_drive();
    walk_reset();
    #1;
    do_reset();
    build_directed();
    // First pass: issue in every cycle; second pass: hold 0..3 cycles.
    for (int pass = 0; pass < 2; pass++) begin
      hold_mode = pass != 0;
      directed_programs();
      random_programs(RANDOM_PROGRAMS);
    end
    require_seen("two ENDLOOPs in a row", seen_double_end);
    require_seen("LOOP-0 skip onto an outer end", seen_skip_to_end);
    require_seen("empty loop body", seen_empty_body);
    require_seen("CMPW pair across an ENDLOOP", seen_cmpw_across);
    require_seen("loop count 1", seen_count_one);
    require_seen("large loop count", seen_big_count);
    require_seen("HALT", seen_halt);
    for (int code = ERR_ILLEGAL; code <= ERR_PC_OVERFLOW; code++)
    require_seen($sformatf("error %s", err_e'(code)), seen_err[code]);
    require_seen("RUN again right after a stop", seen_restart);
    require_seen("abort", seen_abort);
    require_seen("read of an unwritten word", seen_unwritten_read);
    $display("tb_seq_fetch: %0d cycles, %0d reads, stops: HALT %0d ILLEGAL %0d LOOP_DEPTH %0d",
             cycle, seen_reads, seen_halt, seen_err[ERR_ILLEGAL], seen_err[ERR_LOOP_DEPTH]);
    $display("tb_seq_fetch: STRUCT %0d UNWRITTEN %0d PC_OVERFLOW %0d, aborts %0d",
             seen_err[ERR_STRUCT], seen_err[ERR_UNWRITTEN], seen_err[ERR_PC_OVERFLOW], seen_abort);
    if (mismatches != 0) $fatal(1, "FAIL tb_seq_fetch: %0d mismatches", mismatches);
    $display("PASS tb_seq_fetch");
    $finish;
  end

endmodule
