// Unit bench of the March memory BIST (memory BIST page): elver_mbist_top
// with two fault-injectable memories, an APB driver and a cycle reference of
// the operation schedule, the compares, the results and the registers, from
// the page alone; every output compared in every cycle.
module tb_mbist;
  import tb_mbist_fault_pkg::*;
  import tb_mbist_ref_pkg::*;

  // Readings of the page where it leaves a choice (each a question to it):
  // - RESULT read in a setup phase returns bist_result_o of that cycle.
  // - A test's stop on its first failing compare also ends a test whose
  //   failing compare falls in the compare-only cycle L+1 (the end edge is
  //   L+2 either way).
  // - FAIL_COUNT cannot saturate in one test (at most 1,920 failing compares
  //   with both memories and three backgrounds); only the result vector's
  //   4-bit count saturation is reachable.

  localparam int unsigned SEED = 32'h3a7c_0b15;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned REPORTS_PER_KIND = 4;
  localparam int unsigned TRIALS_PER_KIND = 80;
  localparam int unsigned MULTI_TRIALS = 80;
  localparam int unsigned PROG_DATA_W = 24;
  localparam int unsigned CAP_DATA_W = 40;

  logic clk;
  logic done;

  tb_unit_shell #(
      .NAME("tb_mbist"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  // ------------------------------------------------------------ the DUT
  logic rst_n;
  logic seq_running;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic bist_start;
  logic [31:0] bist_result;
  logic irq;
  logic prog_test_mode;
  logic prog_we;
  logic [AW-1:0] prog_waddr;
  logic [PROG_W-1:0] prog_wdata;
  logic [AW-1:0] prog_raddr;
  logic [PROG_W-1:0] prog_rdata;
  logic cap_test_mode;
  logic cap_we;
  logic [AW-1:0] cap_waddr;
  logic [CAP_W-1:0] cap_wdata;
  logic [AW-1:0] cap_raddr;
  logic [CAP_W-1:0] cap_rdata;

  elver_mbist_top u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .seq_running_i   (seq_running),
      .apb_psel_i      (psel),
      .apb_penable_i   (penable),
      .apb_pwrite_i    (pwrite),
      .apb_paddr_i     (paddr),
      .apb_pwdata_i    (pwdata),
      .apb_prdata_o    (prdata),
      .apb_pready_o    (pready),
      .apb_pslverr_o   (pslverr),
      .bist_start_i    (bist_start),
      .bist_result_o   (bist_result),
      .irq_o           (irq),
      .prog_test_mode_o(prog_test_mode),
      .prog_we_o       (prog_we),
      .prog_waddr_o    (prog_waddr),
      .prog_wdata_o    (prog_wdata),
      .prog_raddr_o    (prog_raddr),
      .prog_rdata_i    (prog_rdata),
      .cap_test_mode_o (cap_test_mode),
      .cap_we_o        (cap_we),
      .cap_waddr_o     (cap_waddr),
      .cap_wdata_o     (cap_wdata),
      .cap_raddr_o     (cap_raddr),
      .cap_rdata_i     (cap_rdata)
  );

  // The two memories as the core has them: 64 x 24 and 64 x 40 functional,
  // 32 and 44 bits physical. Their functional ports stay idle.
  logic [PROG_DATA_W-1:0] prog_func_rdata;
  logic [CAP_DATA_W-1:0] cap_func_rdata;
  logic [AW-1:0] func_raddr;

  elver_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(PROG_DATA_W)
  ) u_prog_ram (
      .clk_i       (clk),
      .we_i        (1'b0),
      .waddr_i     ('0),
      .wdata_i     ('0),
      .raddr_i     (func_raddr),
      .rdata_o     (prog_func_rdata),
      .test_mode_i (prog_test_mode),
      .test_we_i   (prog_we),
      .test_waddr_i(prog_waddr),
      .test_wdata_i(prog_wdata),
      .test_raddr_i(prog_raddr),
      .test_rdata_o(prog_rdata)
  );

  elver_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(CAP_DATA_W)
  ) u_cap_ram (
      .clk_i       (clk),
      .we_i        (1'b0),
      .waddr_i     ('0),
      .wdata_i     ('0),
      .raddr_i     (func_raddr),
      .rdata_o     (cap_func_rdata),
      .test_mode_i (cap_test_mode),
      .test_we_i   (cap_we),
      .test_waddr_i(cap_waddr),
      .test_wdata_i(cap_wdata),
      .test_raddr_i(cap_raddr),
      .test_rdata_o(cap_rdata)
  );

  // ---------------------------------------------------------- reporting
  int unsigned cycle;
  int unsigned debug_from = 0;
  int unsigned mismatches;
  int unsigned kind_count[string];
  int unsigned seen[string];
  bit checking;

  function automatic void mismatch(string kind, string text);
    mismatches++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= REPORTS_PER_KIND)
      $display("FAIL tb_mbist: cycle %0d %s: %s", cycle, kind, text);
  endfunction

  function automatic void saw(string what);
    if (!seen.exists(what)) seen[what] = 0;
    seen[what]++;
  endfunction

  function automatic void check(string kind, logic [63:0] actual, logic [63:0] expected);
    if (actual !== expected) mismatch(kind, $sformatf("%h, expected %h", actual, expected));
  endfunction

  // ---------------------------------------------------------- reference
  // Registers and run state of the page, as of the current cycle.
  bit r_busy, r_done, r_refused, r_stopped, r_prog_fail, r_cap_fail;
  logic [1:0] r_run_mem;
  logic [2:0] r_run_bg;
  bit r_run_stop, r_run_jtag;
  int unsigned r_run_pause;
  int unsigned r_fail_count;
  bit r_ff_valid, r_ff_mem;
  int unsigned r_ff_addr, r_ff_elem, r_ff_op, r_ff_bg;
  word_t r_fail_bits;
  logic [1:0] r_cfg_mem;
  logic [2:0] r_cfg_bg;
  bit r_cfg_stop;
  logic [23:0] r_pause;
  bit r_irq_en, r_irq_status;
  logic [31:0] r_result;
  bit r_irq;
  // Test progress: the current cycle is s+1+r_t; r_len operations.
  int unsigned r_t, r_len;
  // A read of the previous cycle, compared in this one.
  bit cmp_valid;
  step_t cmp_step;
  word_t cmp_prog_read, cmp_cap_read;
  // The reference's copies of the two memories, taken at each start.
  fault_mem ref_prog;
  fault_mem ref_cap;
  // Figures of the last test, for the trials.
  int unsigned last_start_cycle, last_end_cycle;
  int unsigned tests_ended;

  function automatic void ref_reset();
    r_busy = 1'b0;
    r_done = 1'b0;
    r_refused = 1'b0;
    r_stopped = 1'b0;
    r_prog_fail = 1'b0;
    r_cap_fail = 1'b0;
    r_run_mem = '0;
    r_run_bg = '0;
    r_run_stop = 1'b0;
    r_run_jtag = 1'b0;
    r_run_pause = 0;
    r_fail_count = 0;
    r_ff_valid = 1'b0;
    r_ff_mem = 1'b0;
    r_ff_addr = 0;
    r_ff_elem = 0;
    r_ff_op = 0;
    r_ff_bg = 0;
    r_fail_bits = '0;
    r_cfg_mem = CFG_RESET[1:0];
    r_cfg_bg = CFG_RESET[6:4];
    r_cfg_stop = CFG_RESET[8];
    r_pause = '0;
    r_irq_en = 1'b0;
    r_irq_status = 1'b0;
    r_result = '0;
    r_irq = 1'b0;
    r_t = 0;
    r_len = 0;
    cmp_valid = 1'b0;
  endfunction

  function automatic bit prog_pass();
    return r_done && r_run_mem[0] && !r_prog_fail && !r_stopped;
  endfunction

  function automatic bit cap_pass();
    return r_done && r_run_mem[1] && !r_cap_fail && !r_stopped;
  endfunction

  function automatic logic [31:0] status_word();
    return {
      15'b0,
      r_run_jtag,
      r_run_stop,
      r_run_bg,
      2'b0,
      r_run_mem,
      r_cap_fail,
      r_prog_fail,
      cap_pass(),
      prog_pass(),
      r_stopped,
      r_refused,
      r_done,
      r_busy
    };
  endfunction

  function automatic logic [31:0] first_fail_word();
    if (!r_ff_valid) return '0;
    return {
      1'b1,
      6'b0,
      r_ff_mem,
      6'b0,
      2'(r_ff_bg),
      2'b0,
      2'(r_ff_op),
      1'b0,
      3'(r_ff_elem),
      2'b0,
      6'(r_ff_addr)
    };
  endfunction

  // Result vector of the current state (section 8).
  function automatic logic [31:0] result_word();
    logic [31:0] value;
    value = '0;
    value[0] = r_done;
    value[1] = r_busy;
    value[2] = r_refused;
    value[3] = r_stopped;
    value[4] = prog_pass();
    value[5] = cap_pass();
    value[6] = r_prog_fail;
    value[7] = r_cap_fail;
    if (r_ff_valid) begin
      value[8] = r_ff_mem;
      value[14:9] = 6'(r_ff_addr);
      value[17:15] = 3'(r_ff_elem);
      value[19:18] = 2'(r_ff_op);
      value[21:20] = 2'(r_ff_bg);
      value[27:22] = 6'(lowest_bit(r_fail_bits));
    end
    value[31:28] = 4'((r_fail_count > RESULT_COUNT_MAX) ? RESULT_COUNT_MAX : r_fail_count);
    return value;
  endfunction

  // Read value and PSLVERR of a transfer whose setup phase is now.
  function automatic void apb_expect(bit write, logic [11:0] addr, logic [31:0] data,
                                     output logic [31:0] rdata, output bit err);
    logic [11:0] offset;
    offset = {addr[11:2], 2'b00};
    rdata = '0;
    err = 1'b0;
    case (offset)
      REG_CTRL: rdata = '0;
      REG_CFG: begin
        rdata = {23'b0, r_cfg_stop, 1'b0, r_cfg_bg, 2'b0, r_cfg_mem};
        err   = write && (data[1:0] == 2'b00 || data[6:4] == 3'b000);
      end
      REG_PAUSE: rdata = {8'b0, r_pause};
      REG_STATUS: begin
        rdata = status_word();
        err   = write;
      end
      REG_FAIL_COUNT: begin
        rdata = 32'(r_fail_count);
        err   = write;
      end
      REG_FIRST_FAIL: begin
        rdata = first_fail_word();
        err   = write;
      end
      REG_FAIL_BITS_LO: begin
        rdata = r_fail_bits[31:0];
        err   = write;
      end
      REG_FAIL_BITS_HI: begin
        rdata = {20'b0, r_fail_bits[43:32]};
        err   = write;
      end
      REG_IRQ_EN: rdata = {31'b0, r_irq_en};
      REG_IRQ_STATUS: rdata = {31'b0, r_irq_status};
      REG_RESULT: begin
        rdata = r_result;
        err   = write;
      end
      default: err = 1'b1;
    endcase
    if (err) saw($sformatf("pslverr_%s", write ? "w" : "r"));
  endfunction

  // ------------------------------------------------------- APB driver
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_req_t;
  apb_req_t apb_q[$];
  int unsigned apb_issued, apb_completed;
  logic [31:0] apb_res_data[int unsigned];
  bit apb_res_err[int unsigned];
  int apb_phase;  // 0 idle, 1 setup, 2 access
  apb_req_t apb_cur;
  logic [31:0] apb_exp_data;
  bit apb_exp_err;

  function automatic void apb_drive();
    if (apb_phase == 1) begin
      apb_phase = 2;
      penable   = 1'b1;
      return;
    end
    if (apb_phase == 2) begin
      apb_phase = 0;
      apb_completed++;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'($urandom);
    paddr = 12'($urandom);
    pwdata = $urandom;
    if (apb_q.size() > 0 && rst_n) begin
      apb_cur = apb_q.pop_front();
      apb_phase = 1;
      psel = 1'b1;
      pwrite = apb_cur.write;
      paddr = apb_cur.addr;
      pwdata = apb_cur.write ? apb_cur.data : $urandom;
    end
  endfunction

  event cycle_done;

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task automatic apb_xfer(bit write, logic [11:0] addr, logic [31:0] data,
                          output logic [31:0] rdata, output bit err);
    int unsigned id;
    id = apb_issued++;
    apb_q.push_back('{write, addr, data});
    while (apb_completed <= id) @(cycle_done);
    rdata = apb_res_data[id];
    err   = apb_res_err[id];
    apb_res_data.delete(id);
    apb_res_err.delete(id);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b1, addr, data, rdata, err);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb_xfer(1'b0, addr, '0, rdata, err);
  endtask

  // ----------------------------------------------------- test hooks
  bit cfg_rst;
  bit cfg_seq_running;
  bit cfg_seq_random;  // seq_running_i random in every cycle
  bit jtag_pulse_req;  // one bist_start_i pulse in the next cycle
  bit jtag_with_apb;  // the pulse in the access cycle of the next CTRL write
  bit irq_clr_at_end;  // an IRQ_STATUS clear whose access phase is L+1
  bit reset_in_test;  // rst_ni low in a random cycle of the running test
  int unsigned reset_at_t;

  // Values of the cycle before its edge, for the start rule (BUSY and CFG
  // of the start cycle itself).
  bit busy_in_cycle;
  logic [1:0] r_cfg_mem_before;
  logic [2:0] r_cfg_bg_before;
  bit r_cfg_stop_before;
  int unsigned r_pause_before;

  function automatic void keep_cycle();
    busy_in_cycle = r_busy;
    r_cfg_mem_before = r_cfg_mem;
    r_cfg_bg_before = r_cfg_bg;
    r_cfg_stop_before = r_cfg_stop;
    r_pause_before = int'(r_pause);
  endfunction

  // ----------------------------------------------------- one cycle
  // The inputs of this cycle are set, the outputs of this cycle compared
  // with the reference, then the reference takes the edge that ends it.
  function automatic void step();
    port_t exp_prog;
    port_t exp_cap;
    step_t cur;
    bit in_op;
    bit start_apb;
    bit start_jtag;
    bit clr_refused;
    bit apb_write_now;
    logic [11:0] apb_offset;
    cycle++;

    // Inputs of this cycle.
    rst_n = !cfg_rst;
    if (reset_in_test && r_busy && r_t == reset_at_t) begin
      rst_n = 1'b0;
      reset_in_test = 1'b0;
      saw("reset_in_test");
    end
    if (irq_clr_at_end && r_busy && r_len > 0 && r_t + 1 == r_len && apb_phase != 1
        && apb_q.size() == 0) begin
      apb_issued++;
      apb_q.push_back('{1'b1, REG_IRQ_STATUS, 32'h1});
      irq_clr_at_end = 1'b0;
    end
    apb_drive();
    seq_running = cfg_seq_random ? 1'($urandom) : cfg_seq_running;
    bist_start  = 1'b0;
    if (jtag_pulse_req) begin
      bist_start = 1'b1;
      jtag_pulse_req = 1'b0;
    end
    if (jtag_with_apb && apb_phase == 2 && apb_cur.write && apb_cur.addr[11:2] == REG_CTRL[11:2]
        && apb_cur.data[0]) begin
      bist_start = 1'b1;
      jtag_with_apb = 1'b0;
      saw("apb_and_jtag_start");
    end
    func_raddr = AW'($urandom);

    // Outputs of this cycle.
    in_op = r_busy && r_t < r_len;
    cur = in_op ? step_at(r_run_bg, r_run_pause, r_t) : '{0, 0, OP_NONE, 0};
    if (debug_from > 0 && cycle >= debug_from && cycle < debug_from + 40)
      $display(
          "debug cycle %0d t %0d: %s e%0d @%0d, port we %b wa %0d ra %0d",
          cycle,
          r_t,
          cur.op.name(),
          cur.elem,
          cur.addr,
          prog_we,
          prog_waddr,
          prog_raddr
      );
    exp_prog = port_of(cur, PROG_W);
    exp_cap  = port_of(cur, CAP_W);
    if (checking) begin
      check("prog_test_mode", prog_test_mode, r_busy && r_run_mem[0]);
      check("cap_test_mode", cap_test_mode, r_busy && r_run_mem[1]);
      if (r_busy && r_run_mem[0]) begin
        check("prog_we", prog_we, exp_prog.we);
        check("prog_waddr", prog_waddr, exp_prog.waddr);
        check("prog_wdata", prog_wdata, exp_prog.wdata);
        check("prog_raddr", prog_raddr, exp_prog.raddr);
      end else begin
        check("prog_idle_port", {prog_we, prog_waddr, prog_wdata, prog_raddr}, '0);
      end
      if (r_busy && r_run_mem[1]) begin
        check("cap_we", cap_we, exp_cap.we);
        check("cap_waddr", cap_waddr, exp_cap.waddr);
        check("cap_wdata", cap_wdata, exp_cap.wdata);
        check("cap_raddr", cap_raddr, exp_cap.raddr);
      end else begin
        check("cap_idle_port", {cap_we, cap_waddr, cap_wdata, cap_raddr}, '0);
      end
      check("bist_result", bist_result, r_result);
      check("irq", irq, r_irq);
      // The memories' answers, against the reference's copies: a fault of
      // the bench, not of the design, if they differ.
      if (cmp_valid && r_run_mem[0]) check("bench_prog_read", prog_rdata, cmp_prog_read);
      if (cmp_valid && r_run_mem[1]) check("bench_cap_read", cap_rdata, cmp_cap_read);
      if (apb_phase == 1) begin
        apb_expect(apb_cur.write, apb_cur.addr, apb_cur.data, apb_exp_data, apb_exp_err);
      end
      if (apb_phase == 2) begin
        check("pready", pready, 1'b1);
        check("pslverr", pslverr, apb_exp_err);
        if (!apb_cur.write) check($sformatf("prdata %03h", apb_cur.addr), prdata, apb_exp_data);
        else check("prdata_write", prdata, '0);
        apb_res_data[apb_completed] = prdata;
        apb_res_err[apb_completed]  = pslverr;
      end else begin
        check("apb_idle", {pready, pslverr, prdata}, '0);
      end
    end else if (apb_phase == 2) begin
      apb_res_data[apb_completed] = prdata;
      apb_res_err[apb_completed]  = 1'b1;
    end

    // The edge that ends this cycle.
    if (!rst_n) begin
      // A transfer cut by the reset ends here, failed.
      if (apb_phase == 1) begin
        apb_res_data[apb_completed] = '0;
        apb_res_err[apb_completed]  = 1'b1;
      end
      if (apb_phase != 0) apb_completed++;
      apb_phase = 0;
      ref_reset();
      keep_cycle();
      return;
    end
    begin
      bit fail_prog;
      bit fail_cap;
      bit ends;
      bit stop_fail;
      logic [31:0] next_result;
      bit next_irq;
      next_result = result_word();
      next_irq = r_irq_en && r_irq_status;
      ends = 1'b0;
      stop_fail = 1'b0;
      // Compare of the read of the previous cycle.
      if (r_busy && cmp_valid) begin
        word_t exp_p;
        word_t exp_c;
        word_t vec_p;
        word_t vec_c;
        exp_p = expected_of(cmp_step, PROG_W);
        exp_c = expected_of(cmp_step, CAP_W);
        vec_p = (exp_p ^ cmp_prog_read) & width_mask(PROG_W);
        vec_c = (exp_c ^ cmp_cap_read) & width_mask(CAP_W);
        fail_prog = r_run_mem[0] && vec_p != '0;
        fail_cap = r_run_mem[1] && vec_c != '0;
        if (fail_prog) r_prog_fail = 1'b1;
        if (fail_cap) r_cap_fail = 1'b1;
        r_fail_count += int'(fail_prog) + int'(fail_cap);
        if (r_fail_count > COUNT_MAX) r_fail_count = COUNT_MAX;
        if ((fail_prog || fail_cap) && !r_ff_valid) begin
          r_ff_valid = 1'b1;
          r_ff_mem = !fail_prog;
          r_ff_addr = cmp_step.addr;
          r_ff_elem = cmp_step.elem;
          r_ff_op = int'(cmp_step.op);
          r_ff_bg = cmp_step.bg;
          r_fail_bits = fail_prog ? vec_p : vec_c;
          saw($sformatf("first_fail_elem%0d", cmp_step.elem));
          saw($sformatf("first_fail_bg%0d", cmp_step.bg));
          saw($sformatf("first_fail_mem%0d", r_ff_mem));
          if (fail_prog && fail_cap) saw("first_fail_both");
        end
        if ((fail_prog || fail_cap) && r_run_stop) stop_fail = 1'b1;
      end
      cmp_valid = 1'b0;
      // The operation of this cycle, taken by the memories on this edge,
      // at the memories' own edge count.
      ref_prog.now = u_prog_ram.edges + 1;
      ref_cap.now = u_cap_ram.edges + 1;
      if (in_op) begin
        if (cur.op == OP_W0 || cur.op == OP_W1) begin
          if (r_run_mem[0]) ref_prog.write(cur.addr, exp_prog.wdata);
          if (r_run_mem[1]) ref_cap.write(cur.addr, exp_cap.wdata);
        end else if (cur.op == OP_R0 || cur.op == OP_R1) begin
          cmp_valid = 1'b1;
          cmp_step = cur;
          cmp_prog_read = r_run_mem[0] ? ref_prog.read(cur.addr) : '0;
          cmp_cap_read = r_run_mem[1] ? ref_cap.read(cur.addr) : '0;
        end
      end
      if (r_busy) begin
        if (stop_fail) begin
          ends = 1'b1;
          r_stopped = 1'b1;
          saw("stop_on_fail");
        end else if (r_t == r_len) begin
          ends = 1'b1;
          if (r_fail_count > 0) saw("run_to_end_with_fails");
        end
        r_t++;
      end
      // Register writes and start requests of this cycle.
      apb_write_now = checking && apb_phase == 2 && apb_cur.write && !apb_exp_err;
      apb_offset = {apb_cur.addr[11:2], 2'b00};
      start_apb = apb_write_now && apb_offset == REG_CTRL && apb_cur.data[0];
      start_jtag = bist_start;
      clr_refused = apb_write_now && apb_offset == REG_CTRL && apb_cur.data[1];
      if (clr_refused) r_refused = 1'b0;
      if (apb_write_now) begin
        case (apb_offset)
          REG_CFG: begin
            r_cfg_mem  = apb_cur.data[1:0];
            r_cfg_bg   = apb_cur.data[6:4];
            r_cfg_stop = apb_cur.data[8];
            if (r_busy) saw("cfg_write_in_test");
          end
          REG_PAUSE: r_pause = apb_cur.data[23:0];
          REG_IRQ_EN: r_irq_en = apb_cur.data[0];
          REG_IRQ_STATUS: if (apb_cur.data[0]) r_irq_status = 1'b0;
          default: ;
        endcase
      end
      if (ends) begin
        if (apb_write_now && apb_offset == REG_IRQ_STATUS && apb_cur.data[0])
          saw("irq_clear_at_end");
        r_busy = 1'b0;
        r_done = 1'b1;
        r_irq_status = 1'b1;
        last_end_cycle = cycle;
        tests_ended++;
      end
      if (start_apb || start_jtag) begin
        // r_busy here is BUSY of this cycle, before the end edge.
        if (busy_in_cycle || seq_running) begin
          r_refused = 1'b1;
          if (seq_running) saw(start_jtag ? "refused_running_jtag" : "refused_running_apb");
          else saw(start_jtag ? "refused_busy_jtag" : "refused_busy_apb");
          if (clr_refused) saw("refused_clr_loses");
        end else begin
          r_busy = 1'b1;
          r_done = 1'b0;
          r_stopped = 1'b0;
          r_prog_fail = 1'b0;
          r_cap_fail = 1'b0;
          r_fail_count = 0;
          r_ff_valid = 1'b0;
          r_ff_mem = 1'b0;
          r_ff_addr = 0;
          r_ff_elem = 0;
          r_ff_op = 0;
          r_ff_bg = 0;
          r_fail_bits = '0;
          r_run_jtag = start_jtag;
          if (start_jtag) begin
            r_run_mem   = CFG_RESET[1:0];
            r_run_bg    = CFG_RESET[6:4];
            r_run_stop  = CFG_RESET[8];
            r_run_pause = 0;
          end else begin
            // CFG and PAUSE as they are in the start cycle.
            r_run_mem   = r_cfg_mem_before;
            r_run_bg    = r_cfg_bg_before;
            r_run_stop  = r_cfg_stop_before;
            r_run_pause = r_pause_before;
          end
          r_t   = 0;
          r_len = test_length(r_run_bg, r_run_pause);
          ref_prog.copy_from(u_prog_ram.model);
          ref_cap.copy_from(u_cap_ram.model);
          last_start_cycle = cycle;
          saw(start_jtag ? "start_jtag" : "start_apb");
          for (int unsigned code = 0; code < BG_COUNT; code++)
          if (r_run_bg[code]) saw($sformatf("bg%0d_run", code));
          if (r_run_pause > 0) saw("pause");
          saw($sformatf("mem%0d_run", r_run_mem));
        end
      end
      r_result = next_result;
      r_irq = next_irq;
    end
    keep_cycle();
  endfunction

  initial begin
    cycle = 0;
    mismatches = 0;
    checking = 1'b0;
    cfg_rst = 1'b1;
    cfg_seq_running = 1'b0;
    cfg_seq_random = 1'b0;
    jtag_pulse_req = 1'b0;
    jtag_with_apb = 1'b0;
    irq_clr_at_end = 1'b0;
    reset_in_test = 1'b0;
    apb_issued = 0;
    apb_completed = 0;
    apb_phase = 0;
    tests_ended = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    bist_start = 1'b0;
    seq_running = 1'b0;
    func_raddr = '0;
    ref_prog = new(WORDS, PROG_W);
    ref_cap = new(WORDS, CAP_W);
    ref_reset();
    keep_cycle();
    forever begin
      @(negedge clk);
      step();
      ->cycle_done;
    end
  end

  // ------------------------------------------------------ test sequence
  task automatic reset_dut();
    cfg_rst = 1'b1;
    wait_cycles(3);
    cfg_rst = 1'b0;
    wait_cycles(2);
  endtask

  // Polls STATUS until the test has ended (BUSY 0, DONE 1); a test longer
  // than the longest this bench starts is a hang.
  task automatic wait_done();
    logic [31:0] status;
    int unsigned started;
    started = cycle;
    do begin
      wait_cycles($urandom_range(40, 0));
      apb_read(REG_STATUS, status);
      if (cycle - started > 20_000) begin
        mismatch("hang", "STATUS.DONE never set");
        break;
      end
    end while (status[0] || !status[1]);
  endtask

  task automatic read_results();
    logic [31:0] value;
    apb_read(REG_STATUS, value);
    apb_read(REG_FAIL_COUNT, value);
    apb_read(REG_FIRST_FAIL, value);
    apb_read(REG_FAIL_BITS_LO, value);
    apb_read(REG_FAIL_BITS_HI, value);
    apb_read(REG_RESULT, value);
  endtask

  task automatic configure(logic [1:0] mem, logic [2:0] bg, bit stop, int unsigned pause);
    apb_write(REG_CFG, {23'b0, stop, 1'b0, bg, 2'b0, mem});
    apb_write(REG_PAUSE, pause);
  endtask

  // One APB-started test to its end, its results read back.
  task automatic run_test(logic [1:0] mem, logic [2:0] bg, bit stop, int unsigned pause);
    int unsigned ended;
    configure(mem, bg, stop, pause);
    ended = tests_ended;
    apb_write(REG_CTRL, CTRL_START);
    wait_done();
    if (tests_ended != ended + 1) mismatch("flow", "the test did not start and end once");
    read_results();
  endtask

  // ------------------------------------------------------- fault trials
  function automatic fault_t random_fault(fault_kind_e kind, int unsigned width, bit other_word);
    fault_t fault;
    fault.kind = kind;
    fault.addr = $urandom_range(WORDS - 1);
    fault.bit_index = $urandom_range(width - 1);
    fault.aggr_addr = fault.addr;
    fault.aggr_bit = $urandom_range(width - 1);
    fault.aggr_rise = 1'($urandom);
    fault.force_value = 1'($urandom);
    fault.other_addr = fault.addr;
    fault.hold_cycles = 0;
    if (kind == FAULT_CF_INV || kind == FAULT_CF_FORCE) begin
      if (other_word) begin
        while (fault.aggr_addr == fault.addr) fault.aggr_addr = $urandom_range(WORDS - 1);
      end else begin
        while (fault.aggr_bit == fault.bit_index) fault.aggr_bit = $urandom_range(width - 1);
      end
    end
    if (kind == FAULT_AF_OTHER || kind == FAULT_AF_TWO) begin
      while (fault.other_addr == fault.addr) fault.other_addr = $urandom_range(WORDS - 1);
    end
    return fault;
  endfunction

  function automatic fault_kind_e kind_of(int unsigned index);
    fault_kind_e kind;
    kind = kind.first();
    repeat (index) kind = kind.next();
    return kind;
  endfunction

  // A random configuration, one or more faults in the tested memories; the
  // design must report what the reference finds, and a single fault of a
  // class March C- detects must be found.
  task automatic fault_trial(fault_kind_e kind, int unsigned faults, bit must_detect,
                             bit intra_word);
    logic [1:0] mem;
    logic [2:0] bg;
    bit stop;
    int unsigned pause;
    bit faulty_prog;
    bit faulty_cap;
    string what;
    mem = 2'($urandom_range(3, 1));
    bg = 3'($urandom_range(7, 1));
    stop = 1'($urandom);
    pause = ($urandom_range(3) == 0) ? $urandom_range(6, 1) : 0;
    faulty_prog = 1'b0;
    faulty_cap = 1'b0;
    what = "";
    for (int unsigned n = 0; n < faults; n++) begin
      fault_t fault;
      bit in_cap;
      fault_kind_e this_kind;
      this_kind = (n == 0) ? kind : kind_of($urandom_range(FAULT_KINDS - 1));
      in_cap = (mem == 2'b11) ? 1'($urandom) : mem[1];
      fault = random_fault(this_kind, in_cap ? CAP_W : PROG_W, !intra_word);
      if (in_cap) begin
        u_cap_ram.model.add_fault(fault);
        faulty_cap = 1'b1;
      end else begin
        u_prog_ram.model.add_fault(fault);
        faulty_prog = 1'b1;
      end
      what = {what, in_cap ? " cap " : " prog ", fault_text(fault)};
    end
    run_test(mem, bg, stop, pause);
    saw($sformatf("trial_%s", kind.name()));
    if (must_detect) begin
      if (faulty_prog && !r_prog_fail)
        mismatch("detect", {"reference: program memory fault not found:", what});
      if (faulty_cap && !r_cap_fail)
        mismatch("detect", {"reference: capture memory fault not found:", what});
    end
    u_prog_ram.model.clear_faults();
    u_cap_ram.model.clear_faults();
  endtask

  // ------------------------------------------------------ directed tests
  // Reset values, access types and every PSLVERR case.
  task automatic test_registers();
    logic [31:0] value;
    bit err;
    logic [11:0] regs[11] = '{
        REG_CTRL,
        REG_CFG,
        REG_PAUSE,
        REG_STATUS,
        REG_FAIL_COUNT,
        REG_FIRST_FAIL,
        REG_FAIL_BITS_LO,
        REG_FAIL_BITS_HI,
        REG_IRQ_EN,
        REG_IRQ_STATUS,
        REG_RESULT
    };
    foreach (regs[i]) apb_read(regs[i], value);
    foreach (regs[i]) apb_read(regs[i] | 12'h003, value);
    apb_xfer(1'b0, 12'h02C, '0, value, err);
    apb_xfer(1'b1, 12'h02C, '1, value, err);
    apb_xfer(1'b0, 12'hFFC, '0, value, err);
    apb_xfer(1'b1, 12'h800, '1, value, err);
    // Read-only registers refuse writes and keep their values.
    apb_write(REG_STATUS, '1);
    apb_write(REG_FAIL_COUNT, '1);
    apb_write(REG_FIRST_FAIL, '1);
    apb_write(REG_FAIL_BITS_LO, '1);
    apb_write(REG_FAIL_BITS_HI, '1);
    apb_write(REG_RESULT, '1);
    // CFG with MEM = 0 or BG = 0 is refused.
    apb_write(REG_CFG, 32'h0000_0070);
    apb_write(REG_CFG, 32'h0000_0003);
    apb_write(REG_CFG, 32'hffff_fe8c);
    apb_write(REG_CFG, 32'hffff_ffff);
    apb_write(REG_PAUSE, 32'hffff_ffff);
    apb_write(REG_IRQ_EN, 32'hffff_ffff);
    apb_write(REG_IRQ_STATUS, 32'hffff_ffff);
    apb_write(REG_CTRL, 32'hffff_fffc);
    foreach (regs[i]) apb_read(regs[i], value);
    apb_write(REG_CFG, CFG_RESET);
    apb_write(REG_PAUSE, 0);
    apb_write(REG_IRQ_EN, 0);
    foreach (regs[i]) apb_read(regs[i], value);
  endtask

  // Fault-free runs: every background alone and together, each memory and
  // both, stop-on-fail and run-to-end, with and without a retention pause.
  task automatic test_fault_free();
    for (int unsigned mem = 1; mem <= 3; mem++) begin
      for (int unsigned bg = 1; bg <= 7; bg++) begin
        run_test(2'(mem), 3'(bg), 1'(bg % 2), (bg == 5) ? 3 : 0);
        if ((mem[0] && !prog_pass()) || (mem[1] && !cap_pass()))
          mismatch("fault_free", $sformatf("MEM %0d BG %0d did not pass", mem, bg));
      end
    end
    // A long retention pause on one background.
    run_test(2'b11, 3'b010, 1'b0, 1000);
    if (!prog_pass() || !cap_pass()) mismatch("fault_free", "pause 1000 did not pass");
  endtask

  // Starts while the sequencer runs and while a test runs; the APB and JTAG
  // starts in one cycle; REFUSED_CLR against a refusal.
  task automatic test_refusal();
    logic [31:0] value;
    configure(2'b11, 3'b001, 1'b0, 0);
    cfg_seq_running = 1'b1;
    wait_cycles(2);
    apb_write(REG_CTRL, CTRL_START);
    jtag_pulse_req = 1'b1;
    wait_cycles(3);
    read_results();
    apb_write(REG_CTRL, CTRL_START | CTRL_REFUSED_CLR);
    read_results();
    cfg_seq_running = 1'b0;
    apb_write(REG_CTRL, CTRL_REFUSED_CLR);
    apb_read(REG_STATUS, value);
    // A start while a test runs: the test goes on; REFUSED_CLR in the same
    // write loses against the refusal.
    apb_write(REG_CTRL, CTRL_START);
    wait_cycles(20);
    apb_write(REG_CTRL, CTRL_START);
    jtag_pulse_req = 1'b1;
    wait_cycles(30);
    apb_write(REG_CTRL, CTRL_START | CTRL_REFUSED_CLR);
    // seq_running_i is looked at only in the start cycle.
    cfg_seq_random = 1'b1;
    wait_done();
    cfg_seq_random = 1'b0;
    read_results();
    // An accepted start with REFUSED_CLR clears REFUSED.
    apb_write(REG_CTRL, CTRL_START | CTRL_REFUSED_CLR);
    wait_done();
    read_results();
    // The APB and JTAG starts in one cycle: one request, the JTAG one.
    configure(2'b01, 3'b100, 1'b1, 2);
    jtag_with_apb = 1'b1;
    apb_write(REG_CTRL, CTRL_START);
    wait_done();
    read_results();
    // A JTAG start alone: the default configuration, CFG unchanged.
    jtag_pulse_req = 1'b1;
    wait_cycles(2);
    apb_read(REG_CFG, value);
    wait_done();
    read_results();
  endtask

  // The interrupt: enabled, cleared, and a clear in the end cycle loses.
  task automatic test_irq();
    logic [31:0] value;
    apb_write(REG_IRQ_EN, 32'h1);
    run_test(2'b10, 3'b001, 1'b0, 0);
    apb_write(REG_IRQ_STATUS, 32'h1);
    apb_read(REG_IRQ_STATUS, value);
    // No polling here, so that the driver is free for the clear aimed at
    // the end cycle.
    configure(2'b01, 3'b001, 1'b0, 0);
    irq_clr_at_end = 1'b1;
    apb_write(REG_CTRL, CTRL_START);
    wait_cycles(700);
    if (irq_clr_at_end) mismatch("flow", "no IRQ_STATUS clear in an end cycle");
    apb_read(REG_IRQ_STATUS, value);
    read_results();
    // CFG and PAUSE written during a test change nothing of it.
    configure(2'b11, 3'b011, 1'b0, 0);
    apb_write(REG_CTRL, CTRL_START);
    wait_cycles(100);
    configure(2'b01, 3'b100, 1'b1, 7);
    wait_done();
    read_results();
    apb_write(REG_IRQ_STATUS, 32'h1);
    apb_write(REG_IRQ_EN, 32'h0);
  endtask

  // Faults whose first failing compare March C- theory puts in a known
  // element, with the solid background (hand-derived from the element
  // table of section 5): a check of the reference as well as of the design.
  task automatic aimed_fault(fault_t fault, int unsigned elem, int unsigned op, int unsigned addr);
    // The derivations start from a memory holding the background, so that
    // M0 makes no transition.
    for (int unsigned i = 0; i < WORDS; i++) u_prog_ram.model.cells[i] = '0;
    u_prog_ram.model.add_fault(fault);
    run_test(2'b01, 3'b001, 1'b0, 0);
    u_prog_ram.model.clear_faults();
    if (!r_ff_valid || r_ff_elem != elem || r_ff_op != op || r_ff_addr != addr || r_ff_mem
        || r_fail_bits != (word_t'(1) << fault.bit_index))
      mismatch("aimed", $sformatf(
               "%s: first fail element %0d op %0d address %0d, expected %0d %0d %0d",
               fault_text(
                   fault
               ),
               r_ff_elem,
               r_ff_op,
               r_ff_addr,
               elem,
               op,
               addr
               ));
  endtask

  task automatic test_aimed_elements();
    fault_t fault;
    for (int n = 0; n < 4; n++) begin
      int unsigned low;
      int unsigned high;
      low   = $urandom_range(WORDS - 2);
      high  = $urandom_range(WORDS - 1, low + 1);
      fault = random_fault(FAULT_SA1, PROG_W, 1'b1);
      aimed_fault(fault, 1, OP_R0, fault.addr);
      fault = random_fault(FAULT_SA0, PROG_W, 1'b1);
      aimed_fault(fault, 2, OP_R1, fault.addr);
      // Aggressor fall forces the victim to 1, aggressor above: M3 r0.
      fault = random_fault(FAULT_CF_FORCE, PROG_W, 1'b1);
      fault.aggr_rise = 1'b0;
      fault.force_value = 1'b1;
      fault.aggr_addr = high;
      fault.addr = low;
      aimed_fault(fault, 3, OP_R0, low);
      // Aggressor rise forces the victim to 0, aggressor below: M4 r1.
      fault.aggr_rise = 1'b1;
      fault.force_value = 1'b0;
      fault.aggr_addr = low;
      fault.addr = high;
      aimed_fault(fault, 4, OP_R1, high);
      // Aggressor fall forces the victim to 1, aggressor below: M5 r0.
      fault.aggr_rise = 1'b0;
      fault.force_value = 1'b1;
      fault.aggr_addr = low;
      fault.addr = high;
      aimed_fault(fault, 5, OP_R0, high);
    end
  endtask

  // Retention faults: a cell that decays after H cycles without a write.
  // Without a pause no cell is held longer than 254 cycles (M2 write to M3
  // read of address 0), so a hold of 400 is found only with a retention
  // pause; a pause of 500 holds every cell more than 564 cycles after M0.
  task automatic test_retention();
    fault_t fault;
    for (int n = 0; n < 8; n++) begin
      for (int with_pause = 0; with_pause < 2; with_pause++) begin
        fault = random_fault(FAULT_SA0, PROG_W, 1'b1);
        fault.kind = FAULT_RETENTION;
        fault.hold_cycles = 400;
        fault.force_value = 1'($urandom);
        u_prog_ram.model.add_fault(fault);
        run_test(2'b01, 3'($urandom_range(7, 1)), 1'b0, with_pause ? 500 : 0);
        u_prog_ram.model.clear_faults();
        if (with_pause && !r_prog_fail)
          mismatch("retention", {"not found with a pause of 500: ", fault_text(fault)});
        if (!with_pause && r_prog_fail)
          mismatch("retention", {"found without a pause: ", fault_text(fault)});
        if (with_pause && r_prog_fail) saw("retention_found_with_pause");
      end
    end
  endtask

  // Reset in the middle of tests, at random points.
  task automatic test_reset_in_operation();
    for (int n = 0; n < 6; n++) begin
      configure(2'b11, 3'b111, 1'b0, n);
      u_prog_ram.model.add_fault(random_fault(FAULT_SA1, PROG_W, 1'b1));
      reset_at_t = $urandom_range(1900, 1);
      reset_in_test = 1'b1;
      apb_write(REG_CTRL, CTRL_START);
      while (reset_in_test) wait_cycles(1);
      wait_cycles($urandom_range(3, 1));
      read_results();
      u_prog_ram.model.clear_faults();
    end
  endtask

  // The same cell stuck in both memories: both fail in one compare, the
  // program memory is recorded. Then many failing compares: the result
  // vector's count saturates at 15.
  task automatic test_many_fails();
    fault_t fault;
    fault = random_fault(FAULT_SA1, PROG_W, 1'b1);
    u_prog_ram.model.add_fault(fault);
    u_cap_ram.model.add_fault(fault);
    run_test(2'b11, 3'b001, 1'b0, 0);
    for (int n = 0; n < 4; n++) begin
      fault = random_fault(FAULT_SA0, PROG_W, 1'b1);
      u_prog_ram.model.add_fault(fault);
      fault = random_fault(FAULT_SA1, CAP_W, 1'b1);
      u_cap_ram.model.add_fault(fault);
    end
    run_test(2'b11, 3'b111, 1'b0, 0);
    if (r_fail_count <= RESULT_COUNT_MAX) mismatch("flow", "fewer than 16 failing compares");
    else saw("result_count_saturated");
    run_test(2'b11, 3'b001, 1'b1, 0);
    u_prog_ram.model.clear_faults();
    u_cap_ram.model.clear_faults();
  endtask

  // Test time of the page (section 6): start cycle to DONE.
  task automatic test_timing();
    int unsigned length;
    run_test(2'b01, 3'b001, 1'b0, 0);
    length = last_end_cycle - last_start_cycle;
    $display("MEASURE mbist_one_background cycles=%0d (page: 642)", length + 1);
    if (length + 1 != 642) mismatch("timing", $sformatf("one background: %0d cycles", length + 1));
    run_test(2'b11, 3'b111, 1'b0, 0);
    length = last_end_cycle - last_start_cycle;
    $display("MEASURE mbist_three_backgrounds cycles=%0d (page: 1922)", length + 1);
    if (length + 1 != 1922)
      mismatch("timing", $sformatf("three backgrounds: %0d cycles", length + 1));
  endtask

  string required_events[] = '{
      "start_apb",
      "start_jtag",
      "apb_and_jtag_start",
      "bg0_run",
      "bg1_run",
      "bg2_run",
      "pause",
      "mem1_run",
      "mem2_run",
      "mem3_run",
      "stop_on_fail",
      "run_to_end_with_fails",
      "refused_running_apb",
      "refused_running_jtag",
      "refused_busy_apb",
      "refused_busy_jtag",
      "refused_clr_loses",
      "irq_clear_at_end",
      "cfg_write_in_test",
      "reset_in_test",
      "result_count_saturated",
      "retention_found_with_pause",
      "first_fail_elem1",
      "first_fail_elem2",
      "first_fail_elem3",
      "first_fail_elem4",
      "first_fail_elem5",
      "first_fail_bg0",
      "first_fail_bg1",
      "first_fail_bg2",
      "first_fail_mem0",
      "first_fail_mem1",
      "first_fail_both",
      "pslverr_r",
      "pslverr_w"
  };

  initial begin
    void'($value$plusargs("debug_from=%d", debug_from));
    void'($urandom(SEED));
    done = 1'b0;
    reset_dut();
    checking = 1'b1;
    reset_dut();
    test_registers();
    test_timing();
    test_fault_free();
    test_refusal();
    test_irq();
    test_aimed_elements();
    for (int unsigned kind = 0; kind < FAULT_KINDS; kind++) begin
      for (int unsigned trial = 0; trial < TRIALS_PER_KIND; trial++) begin
        fault_trial(kind_of(kind), 1, 1'b1, 1'b0);
      end
      // Coupling within one word: compared with the reference only.
      if (kind_of(kind) == FAULT_CF_INV || kind_of(kind) == FAULT_CF_FORCE)
        for (int unsigned trial = 0; trial < 4; trial++) fault_trial(kind_of(kind), 1, 1'b0, 1'b1);
    end
    for (int unsigned trial = 0; trial < MULTI_TRIALS; trial++)
    fault_trial(kind_of($urandom_range(FAULT_KINDS - 1)), $urandom_range(4, 2), 1'b0, 1'b0);
    test_many_fails();
    test_retention();
    test_reset_in_operation();
    reset_dut();
    read_results();
    if (u_prog_ram.conflicts != 0 || u_cap_ram.conflicts != 0)
      mismatch("conflict", "a test port read the address written on the same edge");
    foreach (seen[name]) $display("seen %s: %0d", name, seen[name]);
    foreach (required_events[i])
    if (!seen.exists(required_events[i]))
      mismatch("coverage", $sformatf("%s never happened", required_events[i]));
    $display("tb_mbist: %0d tests ended, %0d test writes and %0d test reads, %0d cycles",
             tests_ended, u_prog_ram.test_writes + u_cap_ram.test_writes,
             u_prog_ram.test_reads + u_cap_ram.test_reads, cycle);
    foreach (kind_count[kind]) $display("mismatches %s: %0d", kind, kind_count[kind]);
    if (mismatches == 0) begin
      done = 1'b1;
    end else begin
      $display("FAIL tb_mbist: %0d mismatches", mismatches);
      $fatal(1, "tb_mbist failed");
    end
  end

endmodule
