// Memory BIST scenarios of tb_sys: March C- started over APB (region 0x3000)
// and by the JTAG MBIST instruction, and a reference of the memory BIST page
// (sections 4 to 8) that predicts both memory test ports on every cycle,
// the read data the memories return, every register, the result vector and
// bist_irq_o; the core's refusals and its state after a test are the
// model's, fed the design's test mode.

localparam logic [15:0] MB_BASE = 16'h3000;
localparam logic [11:0] MB_CTRL = 12'h00;
localparam logic [11:0] MB_CFG = 12'h04;
localparam logic [11:0] MB_PAUSE = 12'h08;
localparam logic [11:0] MB_STATUS = 12'h0C;
localparam logic [11:0] MB_FAIL_COUNT = 12'h10;
localparam logic [11:0] MB_FIRST_FAIL = 12'h14;
localparam logic [11:0] MB_FAIL_BITS_LO = 12'h18;
localparam logic [11:0] MB_FAIL_BITS_HI = 12'h1C;
localparam logic [11:0] MB_IRQ_EN = 12'h20;
localparam logic [11:0] MB_IRQ_STATUS = 12'h24;
localparam logic [11:0] MB_RESULT = 12'h28;
localparam logic [3:0] INSTR_MBIST = 4'h4;
localparam logic [3:0] ST_UPDATE_IR = 4'hD;
localparam logic [3:0] ST_RUN_IDLE = 4'hC;
localparam int MB_WORDS = 64;
localparam int MB_PROG_W = 32;
localparam int MB_CAP_W = 44;
localparam logic [43:0] MB_ODD_BITS = 44'hAAA_AAAA_AAAA;

// ----------------------------------------------------------- reference
bit                 mb_ref_on = 1'b0;
logic        [ 1:0] mbr_cfg_mem;
logic        [ 2:0] mbr_cfg_bg;
logic               mbr_cfg_stop;
logic        [23:0] mbr_pause;
logic               mbr_busy;
logic               mbr_done;
logic               mbr_refused;
logic        [ 1:0] mbr_run_mem;
logic        [ 2:0] mbr_run_bg;
logic               mbr_run_stop;
logic               mbr_run_jtag;
int                 mbr_run_pause;
logic               mbr_irq_en;
logic               mbr_irq_status;
logic               mbr_irq;
logic        [31:0] mbr_result;
int unsigned        mbr_start_cycle;
int                 mbr_backgrounds;
// A read of the last cycle, compared in this one.
bit                 mbr_compare_q;
logic        [43:0] mbr_expect_q;
logic               mbr_setup_q;
logic               mbr_jtag_rise_q;
// Events seen.
int unsigned        mb_tests;
int unsigned        mb_jtag_tests;
int unsigned        mb_refusals;
int unsigned        mb_refused_at_run;
int unsigned        mb_compares;
int unsigned        mb_end_cycle;
int unsigned        mb_ties;

task automatic mb_ref_reset();
  mbr_cfg_mem = 2'b11;
  mbr_cfg_bg = 3'b111;
  mbr_cfg_stop = 1'b0;
  mbr_pause = '0;
  mbr_busy = 1'b0;
  mbr_done = 1'b0;
  mbr_refused = 1'b0;
  mbr_run_mem = '0;
  mbr_run_bg = '0;
  mbr_run_stop = 1'b0;
  mbr_run_jtag = 1'b0;
  mbr_run_pause = 0;
  mbr_irq_en = 1'b0;
  mbr_irq_status = 1'b0;
  mbr_irq = 1'b0;
  mbr_result = '0;
  mbr_start_cycle = 0;
  mbr_backgrounds = 0;
  mbr_compare_q = 1'b0;
  mbr_expect_q = '0;
  mbr_setup_q = 1'b0;
  mbr_jtag_rise_q = 1'b0;
endtask

// A test of the reference never fails a compare: the memories work.
function automatic logic [31:0] mb_status();
  logic prog_pass;
  logic cap_pass;
  prog_pass = mbr_done && mbr_run_mem[0];
  cap_pass  = mbr_done && mbr_run_mem[1];
  return {
    15'd0,
    mbr_run_jtag,
    mbr_run_stop,
    mbr_run_bg,
    2'd0,
    mbr_run_mem,
    2'b00,
    cap_pass,
    prog_pass,
    1'b0,
    mbr_refused,
    mbr_done,
    mbr_busy
  };
endfunction

function automatic logic [31:0] mb_vector();
  logic [31:0] status;
  status = mb_status();
  return {24'd0, status[7:2], mbr_busy, mbr_done};
endfunction

function automatic logic [31:0] mb_ref_read(input logic [11:0] offset, output bit err);
  err = 1'b0;
  case ({
    offset[11:2], 2'b00
  })
    MB_CTRL: return 32'd0;
    MB_CFG: return {23'd0, mbr_cfg_stop, 1'b0, mbr_cfg_bg, 2'd0, mbr_cfg_mem};
    MB_PAUSE: return 32'(mbr_pause);
    MB_STATUS: return mb_status();
    MB_FAIL_COUNT, MB_FIRST_FAIL, MB_FAIL_BITS_LO, MB_FAIL_BITS_HI: return 32'd0;
    MB_IRQ_EN: return 32'(mbr_irq_en);
    MB_IRQ_STATUS: return 32'(mbr_irq_status);
    MB_RESULT: return mbr_result;
    default: begin
      err = 1'b1;
      return 32'd0;
    end
  endcase
endfunction

// Background word at address a, physical width of the capture memory (the
// program memory takes bits 31..0): solid, checkerboard, column stripe.
function automatic logic [43:0] mb_background(input int code, input int address);
  case (code)
    0: return 44'd0;
    1: return address % 2 == 0 ? MB_ODD_BITS : ~MB_ODD_BITS;
    default: return MB_ODD_BITS;
  endcase
endfunction

// Operation k of the test (memory BIST page, section 6): kind 0 none,
// 1 write, 2 read; the address and the word written or expected.
task automatic mb_operation(input int k, output int kind, output int address,
                            output logic [43:0] word);
  int period;
  int bg_index;
  int t;
  int code;
  int seen;
  int u;
  bit invert;
  period = 640 + 2 * mbr_run_pause;
  bg_index = k / period;
  t = k % period;
  code = 0;
  seen = 0;
  for (int b = 0; b < 3; b++) begin
    if (mbr_run_bg[b]) begin
      if (seen == bg_index) code = b;
      seen++;
    end
  end
  kind = 0;
  address = 0;
  invert = 1'b0;
  u = 0;
  if (t < 64) begin
    kind = 1;
    address = t;
  end else if (t < 64 + mbr_run_pause) begin
    kind = 0;
  end else if (t < 192 + mbr_run_pause) begin
    u = t - 64 - mbr_run_pause;
    kind = u % 2 == 0 ? 2 : 1;
    address = u / 2;
    invert = u % 2 == 1;
  end else if (t < 192 + 2 * mbr_run_pause) begin
    kind = 0;
  end else if (t < 320 + 2 * mbr_run_pause) begin
    u = t - 192 - 2 * mbr_run_pause;
    kind = u % 2 == 0 ? 2 : 1;
    address = u / 2;
    invert = u % 2 == 0;
  end else if (t < 448 + 2 * mbr_run_pause) begin
    u = t - 320 - 2 * mbr_run_pause;
    kind = u % 2 == 0 ? 2 : 1;
    address = 63 - u / 2;
    invert = u % 2 == 1;
  end else if (t < 576 + 2 * mbr_run_pause) begin
    u = t - 448 - 2 * mbr_run_pause;
    kind = u % 2 == 0 ? 2 : 1;
    address = 63 - u / 2;
    invert = u % 2 == 0;
  end else begin
    kind = 2;
    address = t - 576 - 2 * mbr_run_pause;
  end
  word = mb_background(code, address);
  if (invert) word = ~word;
  if (kind == 0) word = '0;
endtask

// The test port of one memory in this cycle against the reference.
task automatic mb_check_port(input string name, input bit selected, input int width,
                             input logic test_mode, input logic we, input logic [5:0] waddr,
                             input logic [43:0] wdata, input logic [5:0] raddr, input int kind,
                             input int address, input logic [43:0] word);
  logic exp_mode;
  logic exp_we;
  logic [5:0] exp_waddr;
  logic [43:0] exp_wdata;
  logic [5:0] exp_raddr;
  logic [43:0] mask;
  mask = (44'd1 << width) - 44'd1;
  exp_mode = selected && mbr_busy;
  exp_we = exp_mode && kind == 1;
  exp_waddr = exp_we ? 6'(address) : 6'd0;
  exp_wdata = exp_we ? word & mask : 44'd0;
  exp_raddr = !exp_mode ? 6'd0 : (kind == 1 ? ~6'(address) : (kind == 2 ? 6'(address) : 6'd0));
  if (test_mode !== exp_mode || we !== exp_we || waddr !== exp_waddr
        || (wdata & mask) !== exp_wdata || raddr !== exp_raddr)
    fail_stop($sformatf(
              "%s test port mode %b we %b waddr %0d wdata %h raddr %0d, BIST reference mode %b we %b waddr %0d wdata %h raddr %0d",
              name,
              test_mode,
              we,
              waddr,
              wdata & mask,
              raddr,
              exp_mode,
              exp_we,
              exp_waddr,
              exp_wdata,
              exp_raddr
              ));
endtask

task automatic mb_ref_cycle();
  int kind;
  int address;
  logic [43:0] word;
  int k;
  bit jtag_start;
  bit apb_start;
  bit refused_clr;
  bit setup;
  bit access;
  bit write;
  logic [11:0] offset;
  logic [31:0] wdata;
  bit start;
  bit ends;
  logic [31:0] vector_next;
  bit irq_next;
  if (!rst_n) begin
    mb_ref_reset();
    return;
  end
  // Ports of this cycle.
  kind = 0;
  address = 0;
  word = '0;
  k = int'(cycle) - int'(mbr_start_cycle) - 1;
  if (mbr_busy && k < mbr_backgrounds * (640 + 2 * mbr_run_pause))
    mb_operation(k, kind, address, word);
  mb_check_port("program memory", mbr_run_mem[0], MB_PROG_W, u_dut.mtest_prog_bus.test_mode,
                u_dut.mtest_prog_bus.we, u_dut.mtest_prog_bus.waddr,
                44'(u_dut.mtest_prog_bus.wdata), u_dut.mtest_prog_bus.raddr, kind, address, word);
  mb_check_port("capture memory", mbr_run_mem[1], MB_CAP_W, u_dut.mtest_cap_bus.test_mode,
                u_dut.mtest_cap_bus.we, u_dut.mtest_cap_bus.waddr, 44'(u_dut.mtest_cap_bus.wdata),
                u_dut.mtest_cap_bus.raddr, kind, address, word);
  // The read of the last cycle: the memories return the word expected.
  if (mbr_compare_q) begin
    mb_compares++;
    if (mbr_run_mem[0] && u_dut.mtest_prog_bus.rdata !== mbr_expect_q[31:0])
      fail_stop($sformatf(
                "program memory test read %h, BIST reference %h",
                u_dut.mtest_prog_bus.rdata,
                mbr_expect_q[31:0]
                ));
    if (mbr_run_mem[1] && u_dut.mtest_cap_bus.rdata !== mbr_expect_q)
      fail_stop(
          $sformatf(
          "capture memory test read %h, BIST reference %h", u_dut.mtest_cap_bus.rdata, mbr_expect_q
          ));
  end
  mbr_compare_q = mbr_busy && kind == 2;
  mbr_expect_q  = word;
  if (bist_irq !== mbr_irq)
    fail_stop($sformatf("bist_irq_o %b, BIST reference %b", bist_irq, mbr_irq));
  if (u_dut.bist_result !== mbr_result)
    fail_stop($sformatf("BIST result vector %h, BIST reference %h", u_dut.bist_result, mbr_result));
  // JTAG start: the cycle after a detected TCK rise in Update-IR that
  // enters Run-Test/Idle with MBIST current (JTAG page, section 11).
  jtag_start = mbr_jtag_rise_q && j_state == ST_RUN_IDLE;
  mbr_jtag_rise_q = j_rise && j_state == ST_UPDATE_IR && j_instr == INSTR_MBIST;
  if (u_dut.bist_start !== jtag_start)
    fail_stop($sformatf("TAP BIST start %b, reference %b", u_dut.bist_start, jtag_start));
  // APB of this cycle (region 0x3).
  setup = apb_psel && !apb_penable && apb_paddr[15:12] == MB_BASE[15:12];
  access = apb_psel && apb_penable && mbr_setup_q && apb_paddr[15:12] == MB_BASE[15:12];
  mbr_setup_q = setup;
  offset = {apb_paddr[11:2], 2'b00};
  wdata = apb_pwdata;
  write = 1'b0;
  if (setup) begin
    bit err;
    logic [31:0] value;
    value = mb_ref_read(offset, err);
    if (apb_pwrite) begin
      if (offset == MB_STATUS || offset == MB_FAIL_COUNT || offset == MB_FIRST_FAIL
            || offset == MB_FAIL_BITS_LO || offset == MB_FAIL_BITS_HI || offset == MB_RESULT)
        err = 1'b1;
      if (offset == MB_CFG && (apb_pwdata[1:0] == 2'd0 || apb_pwdata[6:4] == 3'd0)) err = 1'b1;
      value = 32'd0;
    end
    apb_expect_data = value;
    apb_expect_err  = err;
    apb_expect_set  = 1'b1;
  end
  if (access && apb_pwrite && !apb_expect_err) write = 1'b1;
  apb_start = write && offset == MB_CTRL && wdata[0];
  refused_clr = write && offset == MB_CTRL && wdata[1];
  // Results of this cycle go to the vector of the next (section 8).
  vector_next = mb_vector();
  irq_next = mbr_irq_status && mbr_irq_en;
  // End of a test: the cycle of the last compare (section 6).
  ends = mbr_busy && k == mbr_backgrounds * (640 + 2 * mbr_run_pause);
  if (ends) begin
    mbr_busy = 1'b0;
    mbr_done = 1'b1;
    mb_end_cycle = cycle + 1;
  end
  // Start and refusal (section 7): the JTAG request wins a tie.
  start = apb_start || jtag_start;
  if (apb_start && jtag_start) mb_ties++;
  if (refused_clr) mbr_refused = 1'b0;
  if (start) begin
    if (mbr_busy || u_dut.seq_busy) begin
      mbr_refused = 1'b1;
      mb_refusals++;
      if (u_dut.seq_busy && elver_model_state() != STATE_RUNNING) mb_refused_at_run++;
    end else begin
      mbr_busy = 1'b1;
      mbr_done = 1'b0;
      mbr_start_cycle = cycle;
      mbr_run_jtag = jtag_start;
      mbr_run_mem = jtag_start ? 2'b11 : mbr_cfg_mem;
      mbr_run_bg = jtag_start ? 3'b111 : mbr_cfg_bg;
      mbr_run_stop = jtag_start ? 1'b0 : mbr_cfg_stop;
      mbr_run_pause = jtag_start ? 0 : int'(mbr_pause);
      mbr_backgrounds = int'(mbr_run_bg[0]) + int'(mbr_run_bg[1]) + int'(mbr_run_bg[2]);
      mb_tests++;
      if (jtag_start) mb_jtag_tests++;
    end
  end
  if (write && offset == MB_IRQ_STATUS && wdata[0]) mbr_irq_status = 1'b0;
  if (ends) mbr_irq_status = 1'b1;
  if (write) begin
    case (offset)
      MB_CFG: begin
        mbr_cfg_mem  = wdata[1:0];
        mbr_cfg_bg   = wdata[6:4];
        mbr_cfg_stop = wdata[8];
      end
      MB_PAUSE:  mbr_pause = wdata[23:0];
      MB_IRQ_EN: mbr_irq_en = wdata[0];
      default:   ;
    endcase
  end
  mbr_result = vector_next;
  mbr_irq = irq_next;
endtask

always @(negedge clk) begin
  #(REF_DELAY);
  if (mb_ref_on) mb_ref_cycle();
end

// ----------------------------------------------------------- helpers
task automatic mb_start();
  companion_start();
  mb_ref_reset();
  mb_tests = 0;
  mb_jtag_tests = 0;
  mb_refusals = 0;
  mb_refused_at_run = 0;
  mb_compares = 0;
  mb_ties = 0;
  mb_ref_on = 1'b1;
endtask

task automatic mb_read_all();
  logic [31:0] rdata;
  for (int offset = 0; offset <= 'h28; offset += 4)
    apb_read_expect(MB_BASE + 16'(offset), $sformatf("BIST 0x%02h", offset), rdata);
endtask

task automatic mb_wait_done(input int unsigned max_cycles);
  int unsigned guard;
  guard = 0;
  while ((mbr_busy || u_dut.mtest_prog_bus.test_mode || u_dut.mtest_cap_bus.test_mode)
           && guard < max_cycles) begin
    @(negedge clk);
    guard++;
  end
  if (guard >= max_cycles) fail("the memory test did not end");
  wait_cycles(4);
endtask

// SEL CH2; LOOP 3: SAMPLE; WAIT 500; ENDLOOP; HALT: about 1,550 cycles.
task automatic mb_program(output logic [23:0] words[$]);
  words = '{24'h400002, 24'hC30003, 24'h500000, 24'h1001F4, 24'hA00000, 24'h900000};
endtask

// ------------------------------------------------------------ scenarios
// Start over APB: refused while a program runs and in the cycle in which a
// RUN is accepted; a test with a pause; RUN (and with program_access
// WRITE_WORD and READ_WORD) refused with BUSY while it runs; afterwards
// pass, an empty FIFO, a RUN without reload halting with UNWRITTEN at PC
// 0, then reload and run.
task automatic scn_mbist_apb(input bit program_access);
  logic [23:0] words[$];
  logic [23:0] word;
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  logic [31:0] rdata;
  bit err;
  int unsigned byte_rise;
  mb_start();
  mb_read_all();
  // CFG with no memory or no background is refused.
  apb(1'b1, MB_BASE + 16'(MB_CFG), 32'h70, rdata, err);
  if (!err) fail("CFG with MEM 0 was not refused");
  apb(1'b1, MB_BASE + 16'(MB_CFG), 32'h03, rdata, err);
  if (!err) fail("CFG with BG 0 was not refused");
  // Both memories, checkerboard, a pause of 1,500 cycles.
  apb_write(MB_BASE + 16'(MB_CFG), 32'h23);
  apb_write(MB_BASE + 16'(MB_PAUSE), 32'd1500);
  apb_write(MB_BASE + 16'(MB_IRQ_EN), 32'h1);
  mb_program(words);
  companion_program(words);
  // Refused while the program runs.
  spi.command(CMD_RUN);
  wait_cycles(100);
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h1);
  if (!mbr_refused || mbr_busy) fail("a BIST start while running was not refused");
  wait_not_running();
  mb_read_all();
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h2);
  // Refused in the cycle in which a RUN is accepted: the RUN's byte cycle
  // is two cycles after the edge that first samples its last SCK rise.
  fork
    spi.command(CMD_RUN);
    begin
      @(negedge u_spi.cs_n);
      repeat (8) @(posedge u_spi.sck);
      byte_rise = cycle;
      apb_write_at(MB_BASE + 16'(MB_CTRL), 32'h1, byte_rise + 3);
    end
  join
  if (mb_refused_at_run != 1) fail("the BIST start did not meet the cycle of the RUN's acceptance");
  if (mbr_busy) fail("a BIST start against a RUN of the same cycle was accepted");
  wait_not_running();
  mb_read_all();
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h2);
  companion_status(st, sm);
  if (st[4] == 8'd0) fail("no record in the FIFO before the memory test");
  // The test, and the commands refused with BUSY while it runs.
  spi.command(CMD_CLEAR_FLAGS);
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h1);
  if (!mbr_busy) fail("the BIST start was not accepted");
  apb_read_expect(MB_BASE + 16'(MB_STATUS), "STATUS while busy", rdata);
  spi.command(CMD_RUN);
  if (running) fail("RUN started the sequencer during the memory test");
  if (program_access) begin
    spi.write_word(5, 24'h900000);
    spi.read_word(0, word);
    if (word !== 24'd0) fail($sformatf("READ_WORD during the memory test returned %h", word));
  end
  if (!mbr_busy) fail("the memory test ended before the refused commands");
  companion_status(st, sm);
  if (!st[3][FLAG_BUSY]) fail("BUSY not set by commands during the memory test");
  // A second start while busy is refused; the test goes on.
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h1);
  if (!mbr_busy || !mbr_refused) fail("a start while busy was not refused");
  mb_wait_done(10000);
  mb_read_all();
  rdata = mb_status();
  if (!rdata[1] || !rdata[4] || !rdata[5]) fail("the memory test did not pass both memories");
  if (!bist_irq) fail("bist_irq_o low after the test with IRQ_EN");
  apb_write(MB_BASE + 16'(MB_IRQ_STATUS), 32'h1);
  wait_cycles(2);
  if (bist_irq) fail("bist_irq_o high after the W1C");
  // Afterwards: the FIFO is empty and the program unwritten.
  companion_status(st, sm);
  if (st[4] !== 8'd0 || cap_avail) fail($sformatf("FIFO level %0d after the memory test", st[4]));
  spi.command(CMD_RUN);
  wait_cycles(4);
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_ERROR) || st[1] !== 8'(ERR_UNWRITTEN) || st[2] !== 8'd0)
    fail($sformatf(
         "RUN without reload: state %0d error %0d PC %0d, ERROR UNWRITTEN 0 expected",
         st[0],
         st[1],
         st[2]
         ));
  // Reload and run, compared with the model on every cycle.
  companion_program(words);
  companion_run();
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_DONE)) fail($sformatf("state %0d after the reload's run", st[0]));
  if (st[4] !== 8'd3) fail($sformatf("FIFO level %0d after the run, 3 records expected", st[4]));
  if (mb_tests != 1 || mb_compares != 5 * 64)
    fail($sformatf("%0d tests, %0d compares", mb_tests, mb_compares));
endtask

// Start by the JTAG MBIST instruction (default configuration: both
// memories, three backgrounds), refused while a program runs and while a
// test runs; the result over APB and, with read_over_jtag, over the TAP's
// MBIST data register.
task automatic scn_mbist_jtag(input bit read_over_jtag);
  logic [23:0] words[$];
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  logic [31:0] rdata;
  logic bits[$];
  logic out[$];
  logic [31:0] vector;
  mb_start();
  mb_program(words);
  companion_program(words);
  spi.command(CMD_RUN);
  wait_cycles(50);
  jtag_ir(INSTR_MBIST);
  if (!running) fail("the program ended before the JTAG start");
  if (!mbr_refused || mb_jtag_tests != 0) fail("a JTAG start while running was not refused");
  wait_not_running();
  apb_write(MB_BASE + 16'(MB_CTRL), 32'h2);
  jtag_ir(INSTR_MBIST);
  if (mb_jtag_tests != 1) fail("the JTAG MBIST instruction started no test");
  // A second entry while busy: refused, the test goes on.
  jtag_ir(INSTR_MBIST);
  if (!mbr_busy || !mbr_refused) fail("a JTAG start while busy was not refused");
  mb_wait_done(20000);
  if (mb_end_cycle - mbr_start_cycle != 1922)
    fail($sformatf(
         "the default test ended %0d cycles after its start, 1922 expected",
         mb_end_cycle - mbr_start_cycle
         ));
  mb_read_all();
  rdata = mb_status();
  if (!rdata[1] || !rdata[4] || !rdata[5] || !rdata[16])
    fail("the JTAG test did not pass both memories");
  if (mb_compares != 3 * 5 * 64) fail($sformatf("%0d compares, 960 expected", mb_compares));
  // The program is gone: reload and run.
  companion_program(words);
  companion_run();
  companion_status(st, sm);
  if (st[0] !== 8'(STATE_DONE)) fail($sformatf("state %0d after the reload's run", st[0]));
  if (!read_over_jtag) return;
  // The result vector over JTAG: 32 bits captured in Capture-DR.
  vector = mbr_result;
  repeat (32) bits.push_back(1'b0);
  jtag_dr(bits, 1'b0, out);
  for (int i = 0; i < 32; i++)
    if (out[i] !== vector[i]) begin
      fail($sformatf("MBIST data register bit %0d is %b, result vector %h", i, out[i], vector));
      break;
    end
endtask

// RUN in the cycles after a memory test (sequencer specification, section
// 17): refused with BUSY in the first two cycles with both test modes low,
// accepted from the third (here it halts at once with UNWRITTEN at PC 0).
// The RUN byte's cycle is put on each of them with the grid timing of the
// SPI host: the byte cycle is 37 cycles after the cycle of the CS_n fall.
task automatic scn_mbist_run_after();
  localparam int unsigned GRID_BYTE_CYCLE = 37;
  logic [7:0] st[STATUS_BYTES];
  logic [7:0] sm;
  int unsigned first_low;
  int unsigned byte_cycle;
  int saved_timing;
  mb_start();
  // Both memories, solid background only, no pause: test mode for 641
  // cycles from the start edge.
  apb_write(MB_BASE + 16'(MB_CFG), 32'h13);
  saved_timing = spi.timing;
  for (int offset = 0; offset < 3; offset++) begin
    spi.command(CMD_CLEAR_FLAGS);
    wait_cycles(5);
    apb_write_at(MB_BASE + 16'(MB_CTRL), 32'h1, cycle + 4);
    if (!mbr_busy) fail("the BIST start was not accepted");
    first_low = mbr_start_cycle + 2 + 640;
    $display("tb_sys:%s: RUN byte aimed at cycle %0d, test mode low from cycle %0d", scenario,
             first_low + offset, first_low);
    spi.timing = SPI_GRID;
    while (cycle + 1 < first_low + offset - GRID_BYTE_CYCLE) @(negedge clk);
    fork
      spi.command(CMD_RUN);
      begin
        @(negedge u_spi.cs_n);
        repeat (8) @(posedge u_spi.sck);
        byte_cycle = cycle + 3;
      end
    join
    spi.timing = saved_timing;
    if (byte_cycle != first_low + offset)
      fail($sformatf("RUN byte cycle %0d, aimed at %0d", byte_cycle, first_low + offset));
    wait_cycles(4);
    companion_status(st, sm);
    if (offset < 2) begin
      if (!st[3][FLAG_BUSY] || st[0] == 8'(STATE_ERROR))
        fail($sformatf(
             "RUN in cycle %0d after the memory test was not refused (state %0d)", offset + 1, st[0]
             ));
    end else begin
      if (st[3][FLAG_BUSY] || st[0] !== 8'(STATE_ERROR) || st[1] !== 8'(ERR_UNWRITTEN))
        fail($sformatf(
             "RUN in cycle 3 after the memory test: state %0d error %0d BUSY %b",
             st[0],
             st[1],
             st[3][FLAG_BUSY]
             ));
    end
  end
endtask

// An APB start in the cycle of the TAP's start (memory BIST page, section
// 7): one request, the JTAG one, with the default configuration. The TAP's
// start is in the third cycle after the first clock edge that samples the
// TCK rise leaving Update-IR; the APB write's access phase is put there.
task automatic scn_mbist_tie();
  logic [31:0] rdata;
  int unsigned rise_cycle;
  mb_start();
  // One background over APB: a test of the APB's configuration would be
  // 642 cycles, the default one 1,922.
  apb_write(MB_BASE + 16'(MB_CFG), 32'h13);
  fork
    jtag_ir(INSTR_MBIST);
    begin
      do @(posedge tck); while (j_state != ST_UPDATE_IR);
      rise_cycle = cycle;
      apb_write_at(MB_BASE + 16'(MB_CTRL), 32'h1, rise_cycle + 3);
    end
  join
  if (mb_ties != 1) fail("the APB start did not meet the TAP's start");
  if (mb_jtag_tests != 1 || mb_tests != 1) fail("a tie did not start one JTAG test");
  mb_wait_done(20000);
  if (mb_end_cycle - mbr_start_cycle != 1922)
    fail($sformatf(
         "the tie's test ended %0d cycles after its start, 1922 expected",
         mb_end_cycle - mbr_start_cycle
         ));
  apb_read_expect(MB_BASE + 16'(MB_STATUS), "STATUS", rdata);
  if (!rdata[16] || rdata[14:12] !== 3'b111)
    fail("the tie's test did not run the JTAG configuration");
  mb_read_all();
endtask

task automatic run_mbist(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO mbist_apb");
    $display("SCENARIO mbist_busy_access");
    $display("SCENARIO mbist_jtag");
    $display("SCENARIO mbist_jtag_result");
    $display("SCENARIO mbist_run_after");
    $display("SCENARIO mbist_tie");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "mbist_apb": scn_mbist_apb(1'b0);
    "mbist_busy_access": scn_mbist_apb(1'b1);
    "mbist_jtag": scn_mbist_jtag(1'b0);
    "mbist_jtag_result": scn_mbist_jtag(1'b1);
    "mbist_run_after": scn_mbist_run_after();
    "mbist_tie": scn_mbist_tie();
    default: found = 1'b0;
  endcase
endtask
