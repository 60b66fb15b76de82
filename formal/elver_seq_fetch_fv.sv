// Formal harness: the fetch unit keeps at most two loops on its stack, and
// while running an instruction is in D whenever X completes (no fetch
// bubble), for any program memory contents and any instruction lengths.
module elver_seq_fetch_fv
  import elver_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  wr_req,
    input logic [   PROG_AW-1:0] wr_addr,
    input logic [PROG_WIDTH-1:0] wr_data,
    input logic                  rd_req,
    input logic [   PROG_AW-1:0] rd_addr,
    input logic                  run_req,
    input logic                  x_done,
    input logic                  stop_req,
    input logic                  abort_req
);

  // A RUN may be decoded from the third cycle after the cycle of a program
  // access or of reset on: the least this fetch unit needs (word 0 reaches D
  // on the third edge). The host controller gives at least seven, as a RUN
  // byte is a frame of its own (proved as a_run_quiet in the host harness).
  localparam int unsigned QUIET_W = 3;
  localparam logic [QUIET_W-1:0] RUN_QUIET = QUIET_W'(2);
  localparam int unsigned DEPTH_W = 2;

  elver_prog_if prog_bus ();
  elver_instr_if instr_bus ();

  assign prog_bus.wr_en   = wr_req;
  assign prog_bus.wr_addr = wr_addr;
  assign prog_bus.wr_data = wr_data;
  assign prog_bus.rd_req  = rd_req;
  assign prog_bus.rd_addr = rd_addr;

  // Outputs that no property here reads; the instance stays complete.
  logic unused_outputs;
  assign unused_outputs = ^{prog_bus.rd_valid, prog_bus.rd_data, instr_bus.instr.field, mtest_bus.rdata};

  elver_mtest_if #(
      .AW(PROG_AW),
      .DW(PROG_PHYS_W)
  ) mtest_bus ();

  // No memory test here.
  assign mtest_bus.test_mode = 1'b0;
  assign mtest_bus.we = 1'b0;
  assign mtest_bus.waddr = '0;
  assign mtest_bus.wdata = '0;
  assign mtest_bus.raddr = '0;

  elver_seq_fetch u_seq_fetch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .prog      (prog_bus.mem),
      .instr     (instr_bus.fetch),
      .mtest     (mtest_bus.ram),
      .mem_test_i(1'b0)
  );

  // ------------------------------------------------ execute stage model
  // The issue and stop rules of elver_seq_exec (specification section 7)
  // with every instruction length free: X may complete in any cycle while
  // running (x_done), a HALT or an error halt may stop at any issue point
  // with a D word, and ABORT may stop in any running cycle.
  logic running_q;
  logic run_ok_q;
  logic run_start;
  logic at_boundary;
  logic abort_stop;
  logic end_stop;
  logic stop;
  logic issue;

  assign run_start = run_req && run_ok_q;
  assign at_boundary = run_start || (running_q && x_done);
  assign abort_stop = running_q && abort_req;
  assign end_stop = at_boundary && instr_bus.valid && stop_req && !abort_stop;
  assign stop = abort_stop || end_stop;
  assign issue = at_boundary && instr_bus.valid && !stop;

  assign instr_bus.issue = issue;
  assign instr_bus.flush = stop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      run_ok_q  <= 1'b0;
    end else begin
      running_q <= (running_q || run_start) && !stop;
      // RUN is refused while running and in the cycle after a stop edge.
      run_ok_q  <= !run_start && !running_q;
    end
  end

  // Stops one and two cycles ago and the last X completion, for the covers.
  logic stop_q;
  logic stop_2q;
  logic x_done_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stop_q   <= 1'b0;
      stop_2q  <= 1'b0;
      x_done_q <= 1'b0;
    end else begin
      stop_q   <= stop;
      stop_2q  <= stop_q;
      x_done_q <= at_boundary;
    end
  end

  // Cycles since reset or the last program access, saturating.
  logic [QUIET_W-1:0] quiet_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || wr_req || rd_req) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + QUIET_W'(1);
    end
  end

  // ---------------------------------------------------- loop stack view
  logic               inner_valid;
  logic               outer_valid;
  logic [PROG_AW-1:0] inner_start;
  logic [PROG_AW-1:0] inner_last;
  logic [PROG_AW-1:0] outer_start;
  logic [PROG_AW-1:0] outer_last;
  logic               fly_valid;
  logic               fly_is_loop;
  err_e               fly_err;
  logic [DEPTH_W-1:0] depth;
  assign inner_valid = u_seq_fetch.inner_valid_q;
  assign outer_valid = u_seq_fetch.outer_valid_q;
  assign inner_start = u_seq_fetch.inner_q.start;
  assign inner_last  = u_seq_fetch.inner_q.last;
  assign outer_start = u_seq_fetch.outer_q.start;
  assign outer_last  = u_seq_fetch.outer_q.last;
  assign fly_valid   = u_seq_fetch.fly_valid_q;
  assign fly_is_loop = u_seq_fetch.is_loop;
  assign fly_err     = u_seq_fetch.fly_instr.err;
  assign depth       = DEPTH_W'(inner_valid) + DEPTH_W'(outer_valid);

  // The RAM read data is cut free in the .sby: any contents, any word on
  // every read. The one thing the fetch unit may rely on is that its
  // written-word and ENDLOOP maps take the same writes as the RAM, so a word
  // read from a written address is the ENDLOOP word exactly when the map
  // marks it (a write drops the word read in its own cycle).
  localparam logic [PROG_WIDTH-1:0] ENDLOOP_WORD = {MAJ_ENDLOOP, FIELD_W'(0)};
  logic               fly_written;
  logic [PROG_AW-1:0] fly_addr;
  logic               fly_marked;
  logic               fly_is_endloop;
  assign fly_written    = u_seq_fetch.fly_written_q;
  assign fly_addr       = u_seq_fetch.fly_pc_q[PROG_AW-1:0];
  assign fly_marked     = u_seq_fetch.endloop_q[fly_addr];
  assign fly_is_endloop = u_seq_fetch.ram_rdata == ENDLOOP_WORD;

  // The address being fetched lies inside every active loop body: ENDLOOP
  // words are folded, never fetched.
  logic [PC_W-1:0] fetch_pc;
  logic            in_inner;
  logic            in_outer;
  assign fetch_pc = u_seq_fetch.fly_pc_q;
  assign in_inner = (PC_W'(inner_start) <= fetch_pc) && (fetch_pc < PC_W'(inner_last));
  assign in_outer = (PC_W'(outer_start) <= fetch_pc) && (fetch_pc < PC_W'(outer_last));

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      // What the host controller guarantees (proved on it in the host port
      // harness): no program access while running or in a RUN cycle, no
      // write and read in the same cycle, and RUN in its own frame.
      assume (!(wr_req || rd_req) || !(running_q || run_req));
      assume (!(wr_req && rd_req));
      assume (!run_req || (quiet_q >= RUN_QUIET));
      // The abstraction's one link between the free read data and the maps.
      assume (!fly_written || (fly_is_endloop == fly_marked));
      // No fetch bubble: D holds a word whenever X can complete, including
      // the RUN cycle, in which instruction 0 must be there.
      a_no_bubble : assert (!at_boundary || instr_bus.valid);
      a_run_word0 : assert (!run_start || (instr_bus.instr.pc == '0));
      // Idle prefetch: while not running, D holds word 0 or nothing yet.
      a_idle_word0 : assert (running_q || !instr_bus.valid || (instr_bus.instr.pc == '0));
      // Loop stack: at most two levels, packed and properly nested.
      a_loop_depth_max : assert (depth <= DEPTH_W'(LOOP_LEVELS));
      a_loop_packed : assert (!outer_valid || inner_valid);
      a_loop_body : assert (!inner_valid || (inner_start <= inner_last));
      a_loop_nested :
      assert (!(inner_valid && outer_valid)
          || ((outer_start < inner_start) && (inner_last < outer_last)));
      a_fetch_in_inner : assert (!inner_valid || in_inner);
      a_fetch_in_outer : assert (!outer_valid || in_outer);
      // A LOOP predecoded with two loops active carries an error (LOOP_DEPTH
      // unless one of higher priority applies) and is never pushed.
      a_third_level_error :
      assert (!(fly_valid && fly_is_loop && inner_valid && outer_valid) || (fly_err != ERR_NONE));
      // Reachability of the antecedents, for the cover task.
      c_depth_two : cover (running_q && (depth == DEPTH_W'(2)));
      c_third_level : cover (running_q && fly_valid && fly_is_loop && (depth == DEPTH_W'(2)));
      c_back_to_back : cover (running_q && x_done_q && at_boundary && u_seq_fetch.fold);
      c_two_endloops : cover (running_q && fly_valid && u_seq_fetch.fold && u_seq_fetch.outer_hit);
      c_run_after_write : cover (run_start && (quiet_q == RUN_QUIET));
      c_run_after_stop : cover (run_start && stop_2q);
    end
  end

endmodule
