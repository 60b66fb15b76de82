// Unit bench of the capture FIFO: a reference FIFO written from the elver-seq
// specification, section 8 (Capture records and FIFO), and the capture push
// and read interfaces, compared with the design in every cycle; directed
// sequences, then a long random phase on a fixed seed.
module tb_cap_fifo;
  import elver_pkg::*;

  localparam int unsigned CLK_HALF_PS = 10_172;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;
  localparam int unsigned COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int unsigned SEED = 32'h5eed_cf01;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned MAX_REPORTS = 8;
  localparam int unsigned RANDOM_SEGMENTS = 200;
  localparam int unsigned SEGMENT_CYCLES = 5_000;
  // A record becomes takeable two cycles after its push cycle (first-word
  // fall-through from a synchronous RAM).
  localparam int unsigned VISIBLE_DELAY = 2;

  typedef enum logic [1:0] {
    PAIR_NONE,
    PAIR_ACCEPTED,
    PAIR_DROPPED,
    PAIR_DISCARDED
  } pair_state_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cap_avail;

  elver_push_if push_bus ();
  elver_capr_if capr_bus ();
  elver_mtest_if #(
      .AW(CAP_AW),
      .DW(CAP_PHYS_W)
  ) mtest_bus ();

  // No memory test in this bench.
  assign mtest_bus.test_mode = 1'b0;
  assign mtest_bus.we = 1'b0;
  assign mtest_bus.waddr = '0;
  assign mtest_bus.wdata = '0;
  assign mtest_bus.raddr = '0;

  elver_cap_fifo dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .push       (push_bus.sink),
      .capr       (capr_bus.fifo),
      .cap_avail_o(cap_avail),
      .mtest      (mtest_bus.ram),
      .mem_test_i (1'b0)
  );

  always #(CLK_HALF_PS) clk = ~clk;

  // ------------------------------------------------------------ stimulus
  // What the bench drives in the current cycle; cleared after every edge.
  logic drv_push, drv_first, drv_second;
  logic [TAG_W-1:0] drv_tag;
  logic [PAYLOAD_W-1:0] drv_payload;
  logic drv_take, drv_commit, drv_rewind, drv_clear_fifo, drv_clear_flags;

  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  // The fine push owed to a coarse push of the previous cycle.
  bit second_due = 1'b0;

  // ----------------------------------------------------------- reference
  logic [REC_W-1:0] ref_record[$];
  longint unsigned ref_push_cycle[$];
  int unsigned ref_taken = 0;  // taken, not yet committed
  bit ref_overflow = 1'b0;
  int unsigned ref_dropped = 0;
  bit ref_drop_mark = 1'b0;
  pair_state_e ref_pair = PAIR_NONE;

  // Scenario counters: a directed case that never reached its condition is a
  // failure, not a pass.
  int unsigned seen_full_push_commit = 0;
  int unsigned seen_pair_at_62 = 0;
  int unsigned seen_pair_drop = 0;
  int unsigned seen_pair_drop_freed = 0;
  int unsigned seen_saturated = 0;
  int unsigned seen_clear_push = 0;
  int unsigned seen_clear_coarse = 0;
  int unsigned seen_clear_fine = 0;
  int unsigned seen_rewind_taken = 0;
  int unsigned seen_dropped_mark = 0;
  int unsigned seen_take_commit = 0;

  function automatic logic [REC_W-1:0] make_record(logic [TAG_W-1:0] tag, bit dropped,
                                                   logic [PAYLOAD_W-1:0] payload);
    return {tag, 1'b1, dropped, 2'b00, payload};
  endfunction

  function automatic bit ref_head_valid();
    return ref_taken < ref_record.size() && ref_push_cycle[ref_taken] + VISIBLE_DELAY <= cycle;
  endfunction

  function automatic void ref_reset();
    ref_record.delete();
    ref_push_cycle.delete();
    ref_taken = 0;
    ref_overflow = 1'b0;
    ref_dropped = 0;
    ref_drop_mark = 1'b0;
    ref_pair = PAIR_NONE;
  endfunction

  function automatic void ref_count_drop(int unsigned records);
    ref_overflow  = 1'b1;
    ref_dropped   = (ref_dropped + records > COUNT_MAX) ? COUNT_MAX : ref_dropped + records;
    ref_drop_mark = 1'b1;
    if (ref_dropped == COUNT_MAX) seen_saturated++;
  endfunction

  // One clock edge of the reference, from the inputs of the cycle before it.
  function automatic void ref_edge();
    int level_now;
    int commit_now;
    int need;
    level_now  = ref_record.size();
    commit_now = drv_commit ? 1 : 0;
    if (!rst_n) begin
      ref_reset();
      return;
    end
    // Clear first, then the event of the same cycle (host flag rules).
    if (drv_clear_flags) begin
      ref_overflow = 1'b0;
      ref_dropped  = 0;
    end
    if (drv_clear_fifo) begin
      if (drv_push) seen_clear_push++;
      if (drv_push && drv_first) seen_clear_coarse++;
      if (drv_push && drv_second && ref_pair == PAIR_ACCEPTED) seen_clear_fine++;
      ref_record.delete();
      ref_push_cycle.delete();
      ref_taken = 0;
      ref_drop_mark = 1'b0;
      ref_pair = (drv_push && drv_first) ? PAIR_DISCARDED : PAIR_NONE;
      return;
    end
    if (drv_commit) begin
      void'(ref_record.pop_front());
      void'(ref_push_cycle.pop_front());
      ref_taken--;
    end
    if (drv_take) ref_taken++;
    if (drv_take && drv_commit) seen_take_commit++;
    if (drv_rewind) begin
      if (ref_taken != 0) seen_rewind_taken++;
      ref_taken = 0;
    end
    if (!drv_push) return;
    if (drv_second) begin
      // The pair was decided at its coarse push; its space is reserved.
      if (ref_pair == PAIR_ACCEPTED) begin
        ref_record.push_back(make_record(drv_tag, 1'b0, drv_payload));
        ref_push_cycle.push_back(cycle);
      end else if (ref_pair == PAIR_DROPPED && commit_now != 0) begin
        seen_pair_drop_freed++;
      end
      ref_pair = PAIR_NONE;
      return;
    end
    need = drv_first ? 2 : 1;
    if (level_now - commit_now + need <= int'(CAP_DEPTH)) begin
      if (level_now == int'(CAP_DEPTH) && commit_now != 0) seen_full_push_commit++;
      if (drv_first && level_now - commit_now == int'(CAP_DEPTH) - 2) seen_pair_at_62++;
      if (ref_drop_mark) seen_dropped_mark++;
      ref_record.push_back(make_record(drv_tag, ref_drop_mark, drv_payload));
      ref_push_cycle.push_back(cycle);
      ref_drop_mark = 1'b0;
      if (drv_first) ref_pair = PAIR_ACCEPTED;
    end else begin
      ref_count_drop(need);
      if (drv_first) begin
        ref_pair = PAIR_DROPPED;
        seen_pair_drop++;
      end
    end
  endfunction

  // --------------------------------------------------------------- checks
  task automatic fail(string what);
    mismatches++;
    $display("FAIL tb_cap_fifo: cycle %0d: %s", cycle, what);
    if (mismatches >= MAX_REPORTS) $fatal(1, "FAIL tb_cap_fifo: too many mismatches");
  endtask

  task automatic check_outputs();
    int unsigned exp_level;
    bit exp_head_valid;
    exp_level = ref_record.size();
    exp_head_valid = ref_head_valid();
    if (capr_bus.level !== LEVEL_W'(exp_level))
      fail($sformatf("level %0d, expected %0d", capr_bus.level, exp_level));
    if (cap_avail !== (exp_level != 0))
      fail($sformatf("cap_avail_o %b, expected %b (level %0d)", cap_avail, exp_level != 0, exp_level
           ));
    if (cap_avail !== (capr_bus.level != 0))
      fail($sformatf("cap_avail_o %b with level output %0d", cap_avail, capr_bus.level));
    if (capr_bus.overflow !== ref_overflow)
      fail($sformatf("overflow %b, expected %b", capr_bus.overflow, ref_overflow));
    if (capr_bus.dropped_count !== COUNT_W'(ref_dropped))
      fail($sformatf("dropped_count %0d, expected %0d", capr_bus.dropped_count, ref_dropped));
    if (capr_bus.head_valid !== exp_head_valid)
      fail($sformatf(
           "head_valid %b, expected %b (level %0d, taken %0d)",
           capr_bus.head_valid,
           exp_head_valid,
           exp_level,
           ref_taken
           ));
    else if (exp_head_valid && capr_bus.head_record !== ref_record[ref_taken])
      fail($sformatf("head_record %h, expected %h", capr_bus.head_record, ref_record[ref_taken]));
  endtask

  // The reader and the pusher must keep the interface rules themselves.
  task automatic check_stimulus();
    if (drv_take && !ref_head_valid()) $fatal(1, "FAIL tb_cap_fifo: bench takes without head");
    if (drv_commit && ref_taken == 0) $fatal(1, "FAIL tb_cap_fifo: bench commits nothing taken");
    if (drv_rewind && (drv_take || drv_commit))
      $fatal(1, "FAIL tb_cap_fifo: bench rewinds with take or commit");
    if (drv_clear_fifo && (drv_take || drv_commit || drv_rewind))
      $fatal(1, "FAIL tb_cap_fifo: bench clears with a read action");
    if (drv_second != second_due) $fatal(1, "FAIL tb_cap_fifo: bench breaks a TSTAMP pair");
  endtask

  // One cycle: drive, check the outputs of this cycle, take the edge.
  task automatic tick();
    check_stimulus();
    push_bus.push = drv_push;
    push_bus.pair_first = drv_push & drv_first;
    push_bus.pair_second = drv_push & drv_second;
    push_bus.tag = drv_tag;
    push_bus.payload = drv_payload;
    capr_bus.take = drv_take;
    capr_bus.commit = drv_commit;
    capr_bus.rewind = drv_rewind;
    capr_bus.clear_fifo = drv_clear_fifo;
    capr_bus.clear_flags = drv_clear_flags;
    @(negedge clk);
    if (rst_n) check_outputs();
    @(posedge clk);
    ref_edge();
    second_due = drv_push && drv_first && rst_n;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "FAIL tb_cap_fifo: cycle %0d: watchdog", cycle);
    #1;
    idle_drive();
  endtask

  function automatic void idle_drive();
    drv_push = 1'b0;
    drv_first = 1'b0;
    drv_second = 1'b0;
    drv_tag = TAG_W'($urandom);
    drv_payload = $urandom;
    drv_take = 1'b0;
    drv_commit = 1'b0;
    drv_rewind = 1'b0;
    drv_clear_fifo = 1'b0;
    drv_clear_flags = 1'b0;
    // A fine push is owed whatever else the cycle does.
    if (second_due) begin
      drv_push = 1'b1;
      drv_second = 1'b1;
      drv_tag = TAG_TS_FINE;
    end
  endfunction

  // ---------------------------------------------- directed building blocks
  function automatic void set_push_single();
    drv_push = 1'b1;
    drv_tag  = TAG_W'($urandom_range(11, 0));
  endfunction

  function automatic void set_push_coarse();
    drv_push  = 1'b1;
    drv_first = 1'b1;
    drv_tag   = TAG_TS_COARSE;
  endfunction

  task automatic push_singles(int unsigned count);
    repeat (count) begin
      set_push_single();
      tick();
    end
  endtask

  task automatic push_pair();
    set_push_coarse();
    tick();
    tick();  // the fine push is driven by idle_drive
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) tick();
    rst_n = 1'b1;
  endtask

  task automatic expect_value(string what, longint unsigned actual, longint unsigned expected);
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endtask

  // Take every visible record, then commit them all.
  task automatic drain_all();
    while (ref_record.size() != 0) begin
      if (ref_head_valid()) drv_take = 1'b1;
      else if (ref_taken != 0) drv_commit = 1'b1;
      tick();
    end
  endtask

  task automatic clear_all();
    drv_clear_fifo  = 1'b1;
    drv_clear_flags = 1'b1;
    tick();
    idle(2);
  endtask

  // ------------------------------------------------------------ directed
  task automatic directed_visibility();
    // A lone record is takeable exactly two cycles after its push.
    set_push_single();
    tick();
    idle(3);
    // Back-to-back records, taken as soon as each is visible.
    push_singles(5);
    drain_all();
    // Take and commit in the same cycle, as the streamer does.
    push_singles(4);
    idle(2);
    drv_take = 1'b1;
    tick();
    repeat (3) begin
      drv_take   = 1'b1;
      drv_commit = 1'b1;
      tick();
    end
    drv_commit = 1'b1;
    tick();
    idle(2);
  endtask

  task automatic directed_rewind();
    push_singles(6);
    idle(2);
    repeat (3) begin
      drv_take = 1'b1;
      tick();
    end
    drv_rewind = 1'b1;
    tick();
    // The same records come again; commit one, rewind the rest.
    repeat (2) begin
      drv_take = 1'b1;
      tick();
    end
    drv_commit = 1'b1;
    tick();
    drv_rewind = 1'b1;
    tick();
    drv_rewind = 1'b1;  // rewind with nothing taken changes nothing
    tick();
    drain_all();
    idle(2);
  endtask

  task automatic directed_full();
    clear_all();
    push_singles(CAP_DEPTH);
    expect_value("level when filled", ref_record.size(), CAP_DEPTH);
    push_singles(1);  // dropped: OVERFLOW, count 1, DROPPED pending
    expect_value("dropped count after one drop", ref_dropped, 1);
    // A take does not free space: still full.
    idle(1);
    drv_take = 1'b1;
    set_push_single();
    tick();
    // Commit and push in the same cycle on a full FIFO: accepted, DROPPED.
    drv_commit = 1'b1;
    set_push_single();
    tick();
    expect_value("full push with commit", seen_full_push_commit, 1);
    drain_all();
    idle(2);
  endtask

  task automatic directed_pairs();
    clear_all();
    // Level 62: the pair fits exactly.
    push_singles(CAP_DEPTH - 2);
    push_pair();
    expect_value("level after pair at 62", ref_record.size(), CAP_DEPTH);
    // Level 64, commit in the coarse cycle: level - c = 63, both dropped.
    idle(1);
    drv_take = 1'b1;
    tick();
    drv_commit = 1'b1;
    set_push_coarse();
    tick();
    tick();
    expect_value("dropped after pair at 63", ref_dropped, 2);
    // Level 63: dropped even though space frees before the fine push.
    drv_take = 1'b1;
    set_push_coarse();
    tick();
    drv_commit = 1'b1;
    tick();
    expect_value("dropped after pair at 63 freed", ref_dropped, 4);
    // Level 62 now, commit in the coarse cycle: level - c = 61, accepted;
    // the coarse record carries DROPPED, the fine one does not.
    drv_take = 1'b1;
    tick();
    drv_commit = 1'b1;
    set_push_coarse();
    tick();
    tick();
    // A single push after a dropped pair carries the mark.
    drain_all();
    clear_all();
    push_singles(CAP_DEPTH - 1);
    push_pair();
    push_singles(1);
    expect_value("single after pair drop", ref_record.size(), CAP_DEPTH);
    drain_all();
    idle(2);
  endtask

  task automatic directed_clear();
    push_singles(5);
    // Clear with a push in the same cycle: the push is discarded.
    drv_clear_fifo = 1'b1;
    set_push_single();
    tick();
    idle(3);
    // Clear in the coarse cycle discards both records, none counted.
    push_singles(3);
    drv_clear_fifo = 1'b1;
    set_push_coarse();
    tick();
    tick();
    idle(3);
    // Clear in the fine cycle discards the fine record with the rest.
    push_singles(3);
    set_push_coarse();
    tick();
    drv_clear_fifo = 1'b1;
    tick();
    idle(3);
    // Clear removes a pending DROPPED mark.
    push_singles(CAP_DEPTH + 2);
    drv_clear_fifo = 1'b1;
    tick();
    push_singles(2);
    idle(2);
    // Clear of the flags keeps the FIFO and the mark; an event in the same
    // cycle as the clear counts after it.
    push_singles(CAP_DEPTH);
    push_singles(3);
    drv_clear_flags = 1'b1;
    set_push_single();
    tick();
    expect_value("count after clear with drop", ref_dropped, 1);
    drv_clear_flags = 1'b1;
    tick();
    drv_clear_flags = 1'b1;
    set_push_coarse();
    tick();
    tick();
    expect_value("count after clear with pair drop", ref_dropped, 2);
    drain_all();
    clear_all();
  endtask

  task automatic directed_saturation();
    clear_all();
    push_singles(CAP_DEPTH);
    // One drop a cycle up to one short of saturation, then a pair drop.
    push_singles(COUNT_MAX - 1);
    expect_value("count before pair", ref_dropped, COUNT_MAX - 1);
    push_pair();
    expect_value("count after pair", ref_dropped, COUNT_MAX);
    push_singles(3);
    push_pair();
    expect_value("count saturated", ref_dropped, COUNT_MAX);
    drv_clear_flags = 1'b1;
    tick();
    push_singles(COUNT_MAX + 2);
    expect_value("count saturated by singles", ref_dropped, COUNT_MAX);
    drain_all();
    clear_all();
  endtask

  task automatic directed_reset_in_operation();
    push_singles(CAP_DEPTH + 3);
    idle(1);
    drv_take = 1'b1;
    tick();
    set_push_coarse();
    tick();
    // Reset in the fine cycle of a pair, with records taken.
    rst_n = 1'b0;
    tick();
    tick();
    rst_n = 1'b1;
    idle(3);
  endtask

  // -------------------------------------------------------------- random
  // Rates in per mille; each segment draws new ones so that the level walks
  // between empty and full.
  int unsigned rate_push, rate_pair, rate_take, rate_commit, rate_rewind;
  int unsigned rate_clear_fifo, rate_clear_flags;

  function automatic bit chance(int unsigned per_mille);
    return $urandom_range(999, 0) < per_mille;
  endfunction

  function automatic void random_drive();
    if (!second_due && chance(rate_push)) begin
      if (chance(rate_pair)) set_push_coarse();
      else set_push_single();
    end
    if (chance(rate_clear_fifo)) begin
      drv_clear_fifo = 1'b1;
    end else if (ref_taken != 0 && chance(rate_rewind)) begin
      drv_rewind = 1'b1;
    end else begin
      if (ref_taken != 0 && chance(rate_commit)) drv_commit = 1'b1;
      if (ref_head_valid() && chance(rate_take)) drv_take = 1'b1;
    end
    if (chance(rate_clear_flags)) drv_clear_flags = 1'b1;
  endfunction

  task automatic random_phase();
    for (int segment = 0; segment < RANDOM_SEGMENTS; segment++) begin
      rate_push = $urandom_range(1000, 50);
      rate_pair = $urandom_range(500, 0);
      rate_take = $urandom_range(1000, 50);
      rate_commit = $urandom_range(1000, 20);
      rate_rewind = $urandom_range(60, 0);
      rate_clear_fifo = (segment % 4 == 3) ? $urandom_range(20, 1) : 0;
      rate_clear_flags = $urandom_range(20, 0);
      repeat (SEGMENT_CYCLES) begin
        random_drive();
        tick();
      end
      // A rare reset in operation.
      if (segment % 10 == 9) begin
        rst_n = 1'b0;
        tick();
        rst_n = 1'b1;
      end
    end
  endtask

  task automatic require_seen(string what, int unsigned count);
    if (count == 0) fail($sformatf("scenario never reached: %s", what));
  endtask

  initial begin
    process self_process;
    self_process = process::self();
    self_process.srandom(SEED);
    idle_drive();
    #1;
    do_reset(3);
    idle(3);
    directed_visibility();
    directed_rewind();
    directed_full();
    directed_pairs();
    directed_clear();
    directed_saturation();
    directed_reset_in_operation();
    random_phase();
    require_seen("full FIFO, push with commit accepted", seen_full_push_commit);
    require_seen("pair accepted at level 62", seen_pair_at_62);
    require_seen("pair dropped", seen_pair_drop);
    require_seen("pair dropped, space freed before the fine push", seen_pair_drop_freed);
    require_seen("dropped count saturated", seen_saturated);
    require_seen("clear with a push", seen_clear_push);
    require_seen("clear in a coarse cycle", seen_clear_coarse);
    require_seen("clear in a fine cycle", seen_clear_fine);
    require_seen("rewind of taken records", seen_rewind_taken);
    require_seen("DROPPED mark carried", seen_dropped_mark);
    require_seen("take and commit together", seen_take_commit);
    if (mismatches != 0) $fatal(1, "FAIL tb_cap_fifo: %0d mismatches", mismatches);
    $display("PASS tb_cap_fifo (%0d cycles)", cycle);
    $finish;
  end

endmodule
