// Unit bench of the memory test port (sequencer specification, section 17):
// the RAM wrapper's port selection at the physical width against an array
// model, and the rules of the fetch unit, the capture FIFO and the host
// controller around a memory test, on elver_core driven at its command port.
module tb_ram_test_port;
  import elver_pkg::*;

  localparam int unsigned SEED = 32'h17e5_7b0d;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RANDOM_CYCLES = 200_000;
  localparam int unsigned BYTE_GAP = 16;
  localparam int unsigned WORDS = 64;

  // Host commands and status layout (section 12).
  localparam logic [7:0] C_WRITE_WORD = 8'h10;
  localparam logic [7:0] C_READ_WORD = 8'h11;
  localparam logic [7:0] C_READ_STATUS = 8'h20;
  localparam logic [7:0] C_RUN = 8'h30;
  localparam logic [7:0] C_STREAM = 8'h50;
  localparam logic [7:0] C_CLEAR_FLAGS = 8'h60;
  localparam int unsigned ST_BYTE_STATE = 0;
  localparam int unsigned ST_BYTE_ERR = 1;
  localparam int unsigned ST_BYTE_PC = 2;
  localparam int unsigned ST_BYTE_FLAGS = 3;
  localparam int unsigned ST_BYTE_LEVEL = 4;
  localparam int unsigned ST_BYTE_DROP_LO = 6;
  localparam logic [2:0] STATE_DONE = 3'd2;
  localparam logic [2:0] STATE_ERROR = 3'd3;
  localparam logic [3:0] ERR_CODE_UNWRITTEN = 4'h4;
  localparam int unsigned FLAG_BUSY_BIT = 5;
  localparam int unsigned FLAG_OVERFLOW_BIT = 3;
  // Program words (section 5).
  localparam logic [23:0] W_HALT = 24'h900000;
  localparam logic [23:0] W_TSTAMP = 24'h900001;
  localparam logic [23:0] W_ENDLOOP = 24'hA00000;
  localparam int unsigned TSTAMP_LOOPS = 40;

  logic clk;
  logic done;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  tb_unit_shell #(
      .NAME("tb_ram_test_port"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("FAIL tb_ram_test_port: cycle %0d %s", cycle, what);
  endtask

  // ================================================== part 1: the wrapper
  // The program and capture memory shapes, and a small buffer that stays a
  // flop array of its own width.
  localparam int unsigned PW = ram_phys_width(64, 24);
  localparam int unsigned CW = ram_phys_width(64, 40);
  localparam int unsigned SW = ram_phys_width(8, 40);

  logic w_mode;
  logic f_we;
  logic [5:0] f_waddr;
  logic [39:0] f_wdata;
  logic [5:0] f_raddr;
  logic t_we;
  logic [5:0] t_waddr;
  logic [63:0] t_wdata;
  logic [5:0] t_raddr;
  logic [23:0] p_rdata;
  logic [PW-1:0] p_trdata;
  logic [39:0] c_rdata;
  logic [CW-1:0] c_trdata;
  logic [39:0] s_rdata;
  logic [SW-1:0] s_trdata;

  elver_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(24)
  ) u_wrap_prog (
      .clk_i       (clk),
      .we_i        (f_we),
      .waddr_i     (f_waddr),
      .wdata_i     (f_wdata[23:0]),
      .raddr_i     (f_raddr),
      .rdata_o     (p_rdata),
      .test_mode_i (w_mode),
      .test_we_i   (t_we),
      .test_waddr_i(t_waddr),
      .test_wdata_i(t_wdata[PW-1:0]),
      .test_raddr_i(t_raddr),
      .test_rdata_o(p_trdata)
  );

  elver_ram_1r1w #(
      .DEPTH(64),
      .WIDTH(40)
  ) u_wrap_cap (
      .clk_i       (clk),
      .we_i        (f_we),
      .waddr_i     (f_waddr),
      .wdata_i     (f_wdata),
      .raddr_i     (f_raddr),
      .rdata_o     (c_rdata),
      .test_mode_i (w_mode),
      .test_we_i   (t_we),
      .test_waddr_i(t_waddr),
      .test_wdata_i(t_wdata[CW-1:0]),
      .test_raddr_i(t_raddr),
      .test_rdata_o(c_trdata)
  );

  elver_ram_1r1w #(
      .DEPTH(8),
      .WIDTH(40)
  ) u_wrap_small (
      .clk_i       (clk),
      .we_i        (f_we),
      .waddr_i     (f_waddr[2:0]),
      .wdata_i     (f_wdata),
      .raddr_i     (f_raddr[2:0]),
      .rdata_o     (s_rdata),
      .test_mode_i (w_mode),
      .test_we_i   (t_we),
      .test_waddr_i(t_waddr[2:0]),
      .test_wdata_i(t_wdata[SW-1:0]),
      .test_raddr_i(t_raddr[2:0]),
      .test_rdata_o(s_trdata)
  );

  // Array models of the physical words; known[] marks written words.
  logic [63:0] m_prog[64];
  logic [63:0] m_cap[64];
  logic [63:0] m_small[8];
  bit known_prog[64];
  bit known_cap[64];
  bit known_small[8];
  bit wrap_checking;
  // The read of the previous cycle: port, address, word expected.
  bit e_valid;
  bit e_test;
  logic [63:0] e_prog, e_cap, e_small;
  bit e_prog_known, e_cap_known, e_small_known;
  int unsigned wrap_test_reads, wrap_func_reads;

  function automatic logic [63:0] mask(int unsigned width);
    return (width >= 64) ? '1 : ((64'd1 << width) - 64'd1);
  endfunction

  // At the negative edge: compare the reads of the previous cycle, then set
  // the ports of this cycle and apply them to the models as the edge will.
  always @(negedge clk) begin
    if (wrap_checking && e_valid) begin
      if (e_test) begin
        if (e_prog_known && 64'(p_trdata) !== e_prog)
          fail($sformatf("wrapper 64x24 test read %h, expected %h", p_trdata, e_prog));
        if (e_cap_known && 64'(c_trdata) !== e_cap)
          fail($sformatf("wrapper 64x40 test read %h, expected %h", c_trdata, e_cap));
        if (e_small_known && 64'(s_trdata) !== e_small)
          fail($sformatf("wrapper 8x40 test read %h, expected %h", s_trdata, e_small));
        wrap_test_reads++;
      end else begin
        if (e_prog_known && 64'(p_rdata) !== (e_prog & mask(24)))
          fail($sformatf("wrapper 64x24 read %h, expected %h", p_rdata, e_prog));
        if (e_cap_known && 64'(c_rdata) !== (e_cap & mask(40)))
          fail($sformatf("wrapper 64x40 read %h, expected %h", c_rdata, e_cap));
        if (e_small_known && 64'(s_rdata) !== (e_small & mask(40)))
          fail($sformatf("wrapper 8x40 read %h, expected %h", s_rdata, e_small));
        wrap_func_reads++;
      end
    end
    e_valid = 1'b0;
    if (wrap_checking) begin
      logic sel_we;
      logic [5:0] sel_waddr;
      logic [5:0] sel_raddr;
      logic [63:0] sel_wdata;
      // Runs of test mode and of functional cycles, both ports random in
      // every cycle: the port not selected must have no effect.
      if ($urandom_range(15) == 0) w_mode = !w_mode;
      f_we = 1'($urandom);
      f_waddr = 6'($urandom);
      f_wdata = {$urandom, $urandom};
      f_raddr = 6'($urandom);
      t_we = 1'($urandom);
      t_waddr = 6'($urandom);
      t_wdata = {$urandom, $urandom};
      t_raddr = 6'($urandom);
      // A test controller never reads the address it writes (section 17);
      // the functional users neither.
      if (t_we && t_raddr == t_waddr) t_raddr = ~t_waddr;
      if (f_we && f_raddr == f_waddr) f_raddr = ~f_waddr;
      if (t_we && t_raddr[2:0] == t_waddr[2:0]) t_raddr[2:0] = ~t_waddr[2:0];
      if (f_we && f_raddr[2:0] == f_waddr[2:0]) f_raddr[2:0] = ~f_waddr[2:0];
      sel_we = w_mode ? t_we : f_we;
      sel_waddr = w_mode ? t_waddr : f_waddr;
      sel_raddr = w_mode ? t_raddr : f_raddr;
      // The functional port writes the padding bits as 0.
      sel_wdata = w_mode ? t_wdata : 64'(f_wdata);
      // Reads see the word before this edge's write (different addresses).
      e_valid = 1'b1;
      e_test = w_mode;
      e_prog = m_prog[sel_raddr];
      e_cap = m_cap[sel_raddr];
      e_small = m_small[sel_raddr[2:0]];
      e_prog_known = known_prog[sel_raddr];
      e_cap_known = known_cap[sel_raddr];
      e_small_known = known_small[sel_raddr[2:0]];
      if (sel_we) begin
        m_prog[sel_waddr] = w_mode ? (sel_wdata & mask(PW)) : (sel_wdata & mask(24));
        m_cap[sel_waddr] = w_mode ? (sel_wdata & mask(CW)) : (sel_wdata & mask(40));
        m_small[sel_waddr[2:0]] = sel_wdata & mask(SW);
        known_prog[sel_waddr] = 1'b1;
        known_cap[sel_waddr] = 1'b1;
        known_small[sel_waddr[2:0]] = 1'b1;
      end
    end
  end

  task automatic wrapper_test();
    w_mode = 1'b0;
    wrap_test_reads = 0;
    wrap_func_reads = 0;
    wrap_checking = 1'b1;
    repeat (RANDOM_CYCLES) @(negedge clk);
    wrap_checking = 1'b0;
    @(negedge clk);
    f_we   = 1'b0;
    t_we   = 1'b0;
    w_mode = 1'b0;
    $display("tb_ram_test_port: wrapper %0d test-port reads, %0d functional reads compared",
             wrap_test_reads, wrap_func_reads);
    if (wrap_test_reads < 1000 || wrap_func_reads < 1000) fail("wrapper: too few reads compared");
  endtask

  // ===================================================== part 2: the core
  elver_cmd_if cmd_bus ();
  elver_capr_if drain_bus ();
  elver_push_if push_obs_bus ();
  elver_tload_if tload_bus ();
  elver_mtest_if #(
      .AW(PROG_AW),
      .DW(PROG_PHYS_W)
  ) mt_prog ();
  elver_mtest_if #(
      .AW(CAP_AW),
      .DW(CAP_PHYS_W)
  ) mt_cap ();

  logic [NUM_CH-1:0] oeb_ch;
  logic oeb_hk;
  logic [1:0] hk_sel;
  logic smpclk, dac_sdo, dac_sck, dac_sync, dac_cal;
  logic running, error, fail_pin, cap_avail;
  logic drain_owner;

  elver_core u_core (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd          (cmd_bus.host),
      .drain        (drain_bus.fifo),
      .drain_req_i  (1'b0),
      .drain_owner_o(drain_owner),
      .trig_i       (1'b0),
      .adc_data_i   ('0),
      .adc_oeb_ch_no(oeb_ch),
      .adc_oeb_hk_no(oeb_hk),
      .adc_hk_sel_o (hk_sel),
      .adc_smpclk_o (smpclk),
      .dac_sdo_o    (dac_sdo),
      .dac_sck_o    (dac_sck),
      .dac_sync_no  (dac_sync),
      .dac_cal_en_o (dac_cal),
      .running_o    (running),
      .error_o      (error),
      .fail_o       (fail_pin),
      .cap_avail_o  (cap_avail),
      .push_obs     (push_obs_bus.src),
      .ext_stop_i   (1'b0),
      .tload        (tload_bus.tbase),
      .mtest_prog   (mt_prog.ram),
      .mtest_cap    (mt_cap.ram)
  );

  assign drain_bus.take = 1'b0;
  assign drain_bus.commit = 1'b0;
  assign drain_bus.rewind = 1'b0;
  assign drain_bus.clear_fifo = 1'b0;
  assign drain_bus.clear_flags = 1'b0;
  assign tload_bus.load = 1'b0;
  assign tload_bus.load_coarse = '0;
  assign tload_bus.load_fine = '0;
  assign cmd_bus.refused = 1'b0;

  // Memory test port drivers: set at the negative edge.
  logic tm_prog, tm_cap;
  logic tp_we, tc_we;
  logic [5:0] tp_waddr, tp_raddr, tc_waddr, tc_raddr;
  logic [PROG_PHYS_W-1:0] tp_wdata;
  logic [ CAP_PHYS_W-1:0] tc_wdata;
  assign mt_prog.test_mode = tm_prog;
  assign mt_prog.we = tp_we;
  assign mt_prog.waddr = tp_waddr;
  assign mt_prog.wdata = tp_wdata;
  assign mt_prog.raddr = tp_raddr;
  assign mt_cap.test_mode = tm_cap;
  assign mt_cap.we = tc_we;
  assign mt_cap.waddr = tc_waddr;
  assign mt_cap.wdata = tc_wdata;
  assign mt_cap.raddr = tc_raddr;

  task automatic tport_idle();
    tp_we = 1'b0;
    tp_waddr = '0;
    tp_wdata = '0;
    tp_raddr = '0;
    tc_we = 1'b0;
    tc_waddr = '0;
    tc_wdata = '0;
    tc_raddr = '0;
  endtask

  // A program memory read through the test port, while in test mode.
  task automatic tport_read_prog(logic [5:0] addr, output logic [PROG_PHYS_W-1:0] word);
    tp_raddr = addr;
    @(negedge clk);
    tp_raddr = '0;
    word = mt_prog.rdata;
  endtask

  task automatic tport_read_cap(logic [5:0] addr, output logic [CAP_PHYS_W-1:0] word);
    tc_raddr = addr;
    @(negedge clk);
    tc_raddr = '0;
    word = mt_cap.rdata;
  endtask

  task automatic tport_write_prog(logic [5:0] addr, logic [PROG_PHYS_W-1:0] word);
    tp_we = 1'b1;
    tp_waddr = addr;
    tp_wdata = word;
    tp_raddr = ~addr;
    @(negedge clk);
    tp_we = 1'b0;
    tp_waddr = '0;
    tp_wdata = '0;
    tp_raddr = '0;
  endtask

  // Command port front end (elver_cmd_if timing): frame_start with the
  // first tx_load, then per byte a tx_load in the cycle of its eighth bit
  // and rx_valid with the byte in the next cycle; frame_end at the end.
  // Returns the bytes taken at each tx_load. byte_cycle[i] is the byte
  // cycle of byte i; the caller may aim the last one (aim_last > 0: its
  // rx_valid in that cycle).
  int unsigned byte_cycle[$];

  task automatic cmd_frame(logic [7:0] bytes[$], int unsigned extra, output logic [7:0] resp[$],
                           input int unsigned aim_last = 0);
    resp.delete();
    byte_cycle.delete();
    cmd_bus.frame_start = 1'b1;
    cmd_bus.tx_load = 1'b1;
    @(posedge clk);
    resp.push_back(cmd_bus.tx_byte);
    @(negedge clk);
    cmd_bus.frame_start = 1'b0;
    cmd_bus.tx_load = 1'b0;
    for (int i = 0; i < bytes.size() + extra; i++) begin
      if (aim_last > 0 && i == bytes.size() - 1) begin
        while (cycle + 1 < aim_last) @(negedge clk);
      end else begin
        repeat (BYTE_GAP) @(negedge clk);
      end
      cmd_bus.tx_load = 1'b1;
      @(posedge clk);
      resp.push_back(cmd_bus.tx_byte);
      @(negedge clk);
      cmd_bus.tx_load  = 1'b0;
      cmd_bus.rx_valid = 1'b1;
      cmd_bus.rx_byte  = (i < bytes.size()) ? bytes[i] : 8'h00;
      byte_cycle.push_back(cycle);
      @(negedge clk);
      cmd_bus.rx_valid = 1'b0;
      cmd_bus.rx_byte  = 8'($urandom);
    end
    repeat (4) @(negedge clk);
    cmd_bus.frame_end = 1'b1;
    @(negedge clk);
    cmd_bus.frame_end = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  task automatic write_word(logic [5:0] addr, logic [23:0] word);
    logic [7:0] resp[$];
    cmd_frame('{C_WRITE_WORD, 8'(addr), word[23:16], word[15:8], word[7:0]}, 0, resp);
  endtask

  task automatic read_word(logic [5:0] addr, output logic [23:0] word);
    logic [7:0] resp[$];
    cmd_frame('{C_READ_WORD, 8'(addr)}, 4, resp);
    word = {resp[3], resp[4], resp[5]};
  endtask

  task automatic read_status(output logic [7:0] status[10]);
    logic [7:0] resp[$];
    cmd_frame('{C_READ_STATUS}, 11, resp);
    for (int i = 0; i < 10; i++) status[i] = resp[2+i];
  endtask

  task automatic simple(logic [7:0] code);
    logic [7:0] resp[$];
    cmd_frame('{code}, 0, resp);
  endtask

  task automatic load_program(logic [23:0] words[$]);
    foreach (words[i]) write_word(6'(i), words[i]);
  endtask

  task automatic wait_stopped();
    int unsigned started;
    started = cycle;
    while (running && cycle - started < 100000) @(negedge clk);
    if (running) fail("program did not stop");
  endtask

  // RUN of a loaded program; expects it to end in DONE.
  task automatic run_ok();
    logic [7:0] status[10];
    simple(C_RUN);
    wait_stopped();
    read_status(status);
    if (status[ST_BYTE_STATE][2:0] != STATE_DONE)
      fail($sformatf("program ended in state %0d, not DONE", status[ST_BYTE_STATE][2:0]));
  endtask

  // After a memory test every word counts as unwritten: RUN halts with
  // UNWRITTEN at PC 0, and READ_WORD reads 0.
  task automatic expect_unwritten(string when);
    logic [ 7:0] status[10];
    logic [23:0] word;
    read_word(6'd0, word);
    if (word != 24'h0) fail($sformatf("%s: word 0 reads %h, not 0 (unwritten)", when, word));
    simple(C_RUN);
    repeat (20) @(negedge clk);
    read_status(status);
    if (status[ST_BYTE_STATE][2:0] != STATE_ERROR || status[ST_BYTE_ERR][3:0] != ERR_CODE_UNWRITTEN
        || status[ST_BYTE_PC][6:0] != 7'd0)
      fail($sformatf(
           "%s: RUN ended in state %0d, error %0d, PC %0d; ERROR, UNWRITTEN, 0 expected",
           when,
           status[ST_BYTE_STATE][2:0],
           status[ST_BYTE_ERR][3:0],
           status[ST_BYTE_PC][6:0]
           ));
  endtask

  logic [23:0] program_words[$];

  // Ends a memory test of both memories in cycle T (test mode low from T)
  // with a RUN byte in cycle T + offset.
  task automatic run_at_test_end(int unsigned offset, bit refused);
    logic [7:0] status[10];
    logic [7:0] resp[$];
    int unsigned test_end;
    tm_prog = 1'b1;
    tm_cap  = 1'b1;
    repeat (20) @(negedge clk);
    simple(C_CLEAR_FLAGS);
    test_end = cycle + 40;
    fork
      cmd_frame('{C_RUN}, 0, resp, test_end + offset);
      begin
        while (cycle < test_end) @(negedge clk);
        tm_prog = 1'b0;
        tm_cap  = 1'b0;
      end
    join
    if (byte_cycle[0] != test_end + offset)
      fail($sformatf("RUN aimed at cycle %0d landed in %0d", test_end + offset, byte_cycle[0]));
    read_status(status);
    if (refused && (!status[ST_BYTE_FLAGS][FLAG_BUSY_BIT] || status[ST_BYTE_STATE][2:0] == STATE_ERROR))
      fail($sformatf("RUN %0d cycles after memory test: not refused with BUSY", offset));
    if (!refused && (status[ST_BYTE_FLAGS][FLAG_BUSY_BIT] || status[ST_BYTE_STATE][2:0] != STATE_ERROR))
      fail($sformatf(
           "RUN %0d cycles after memory test: refused (BUSY %0d, state %0d)",
           offset,
           status[ST_BYTE_FLAGS][FLAG_BUSY_BIT],
           status[ST_BYTE_STATE][2:0]
           ));
    simple(C_CLEAR_FLAGS);
  endtask

  // Program writes and reads whose acting byte falls around the first cycle
  // T of a memory test: one whose RAM access falls in T or later is lost
  // (a read answers 0), an earlier one completes, and from T on both are
  // refused with BUSY (section 17).
  task automatic access_at_test_start();
    logic [7:0] status[10];
    logic [7:0] resp[$];
    logic [PROG_PHYS_W-1:0] pword;
    int unsigned test_start;
    string outcome;
    outcome = "";
    for (int offset = -6; offset <= 1; offset++) begin
      write_word(6'd17, 24'h0F0F0F);
      simple(C_CLEAR_FLAGS);
      test_start = cycle + 150;
      fork
        cmd_frame('{C_WRITE_WORD, 8'd17, 8'hC3, 8'h3C, 8'hA5}, 0, resp, test_start + offset);
        begin
          while (cycle < test_start) @(negedge clk);
          tm_prog = 1'b1;
        end
      join
      if (byte_cycle[4] != test_start + offset) fail("WRITE_WORD byte 4 not on its aimed cycle");
      tport_read_prog(6'd17, pword);
      if (pword !== 32'h000F_0F0F && pword !== 32'h00C3_3CA5)
        fail($sformatf("WRITE_WORD at memory test start, offset %0d: word %h", offset, pword));
      // The write leaves the host on the edge after byte 4 (section 12), so
      // its RAM write falls in cycle T for byte 4 in cycle T - 1: lost.
      if (offset >= -1 && pword !== 32'h000F_0F0F)
        fail($sformatf("WRITE_WORD byte 4 at T%0d reached the RAM", offset));
      if (offset < -1 && pword !== 32'h00C3_3CA5)
        fail($sformatf("WRITE_WORD byte 4 at T%0d, before the test, lost", offset));
      outcome = {
        outcome, $sformatf(" w%0d:%s", offset, pword == 32'h000F_0F0F ? "lost" : "written")
      };
      tm_prog = 1'b0;
      repeat (4) @(negedge clk);
      read_status(status);
      if (offset >= 0 && !status[ST_BYTE_FLAGS][FLAG_BUSY_BIT])
        fail($sformatf("WRITE_WORD in memory test, offset %0d: BUSY not set", offset));
      // READ_WORD of a written word, its byte 1 around T.
      write_word(6'd17, 24'h5A5A5A);
      simple(C_CLEAR_FLAGS);
      test_start = cycle + 150;
      fork
        cmd_frame('{C_READ_WORD, 8'd17}, 4, resp, test_start + offset);
        begin
          while (cycle < test_start) @(negedge clk);
          tm_prog = 1'b1;
        end
      join
      tm_prog = 1'b0;
      repeat (4) @(negedge clk);
      if ({resp[3], resp[4], resp[5]} != 24'h5A5A5A && {resp[3], resp[4], resp[5]} != 24'h0)
        fail($sformatf(
             "READ_WORD at memory test start, offset %0d: %h", offset, {resp[3], resp[4], resp[5]}
             ));
      // Likewise a read with byte 1 in cycle T - 1 reads the RAM in cycle T.
      if (offset >= -1 && {resp[3], resp[4], resp[5]} != 24'h0)
        fail($sformatf("READ_WORD byte 1 at T%0d answered a word", offset));
      if (offset < -1 && {resp[3], resp[4], resp[5]} != 24'h5A5A5A)
        fail($sformatf("READ_WORD byte 1 at T%0d, before the test, answered 0", offset));
      outcome = {
        outcome, $sformatf(" r%0d:%s", offset, {resp[3], resp[4], resp[5]} == 24'h0 ? "0" : "word")
      };
    end
    $display("tb_ram_test_port: accesses around the test start (byte cycle - T):%s", outcome);
  endtask

  task automatic core_test();
    logic [7:0] status[10];
    logic [7:0] resp[$];
    logic [23:0] word;
    logic [PROG_PHYS_W-1:0] pword;
    logic [CAP_PHYS_W-1:0] cword;

    // A program that fills the FIFO past full: 40 TSTAMP pairs.
    program_words = '{{2'b11, 6'd2, 16'(TSTAMP_LOOPS)}, W_TSTAMP, W_ENDLOOP, W_HALT};
    load_program(program_words);
    run_ok();
    read_status(status);
    if (status[ST_BYTE_LEVEL] != 8'd64 || !status[ST_BYTE_FLAGS][FLAG_OVERFLOW_BIT])
      fail($sformatf(
           "FIFO level %0d, OVERFLOW %0d before the test: 64 and 1 expected",
           status[ST_BYTE_LEVEL],
           status[ST_BYTE_FLAGS][FLAG_OVERFLOW_BIT]
           ));
    if (!cap_avail) fail("cap_avail_o low with a full FIFO");

    // Memory test of both memories.
    tm_prog = 1'b1;
    tm_cap  = 1'b1;
    @(negedge clk);
    // The functional writes left the padding bits 0: the program word 1
    // (TSTAMP) and the capture slot 0 (a record) at the physical width.
    tport_read_prog(6'd1, pword);
    if (pword !== PROG_PHYS_W'(W_TSTAMP))
      fail($sformatf("program word 1 through the test port %h, expected %h", pword, W_TSTAMP));
    tport_read_cap(6'd0, cword);
    if (cword[CAP_PHYS_W-1:REC_W] !== '0)
      fail($sformatf("capture slot 0 padding bits %h, expected 0", cword[CAP_PHYS_W-1:REC_W]));
    // The FIFO is held empty (level 0, no CAP_AVAIL) with OVERFLOW and the
    // dropped count kept.
    repeat (2) @(negedge clk);
    if (cap_avail) fail("cap_avail_o high during memory test");
    read_status(status);
    if (status[ST_BYTE_LEVEL] != 8'd0) fail("FIFO level not 0 during memory test");
    if (!status[ST_BYTE_FLAGS][FLAG_OVERFLOW_BIT]) fail("OVERFLOW lost in memory test");
    if (status[ST_BYTE_DROP_LO] != 8'd16)
      fail($sformatf("dropped count %0d in memory test, 16 expected", status[ST_BYTE_DROP_LO]));
    // RUN, WRITE_WORD and READ_WORD are refused with BUSY.
    simple(C_CLEAR_FLAGS);
    simple(C_RUN);
    repeat (10) @(negedge clk);
    if (running) fail("RUN accepted during memory test");
    read_status(status);
    if (!status[ST_BYTE_FLAGS][FLAG_BUSY_BIT]) fail("RUN during memory test: BUSY not set");
    simple(C_CLEAR_FLAGS);
    tport_write_prog(6'd9, 32'h5A5A_5A5A);
    write_word(6'd9, 24'h123456);
    tport_read_prog(6'd9, pword);
    if (pword !== 32'h5A5A_5A5A)
      fail($sformatf("WRITE_WORD in memory test reached the RAM: %h", pword));
    read_status(status);
    if (!status[ST_BYTE_FLAGS][FLAG_BUSY_BIT]) fail("WRITE_WORD during memory test: BUSY not set");
    simple(C_CLEAR_FLAGS);
    read_word(6'd9, word);
    if (word != 24'h0) fail($sformatf("READ_WORD during memory test returned %h", word));
    read_status(status);
    if (!status[ST_BYTE_FLAGS][FLAG_BUSY_BIT]) fail("READ_WORD during memory test: BUSY not set");
    simple(C_CLEAR_FLAGS);
    // RUN in the two cycles after the test ends (the first with test mode
    // low and the next) is refused; one cycle later it is taken (and halts:
    // every word is unwritten now).
    run_at_test_end(0, 1'b1);
    run_at_test_end(1, 1'b1);
    run_at_test_end(2, 1'b0);
    expect_unwritten("after a test of both memories");
    // STREAM after the test: the FIFO is empty, the record goes out zero.
    cmd_frame('{C_STREAM}, 6, resp);
    foreach (resp[i])
      if (i >= 2 && resp[i] != 8'h00) fail("STREAM after memory test sent a record");

    // A test of the capture memory alone: program words count as unwritten
    // too.
    simple(C_CLEAR_FLAGS);
    program_words = '{W_TSTAMP, W_HALT};
    load_program(program_words);
    run_ok();
    tm_cap = 1'b1;
    repeat (30) @(negedge clk);
    tm_cap = 1'b0;
    repeat (3) @(negedge clk);
    expect_unwritten("after a test of the capture memory alone");
    // And the program memory alone.
    load_program(program_words);
    run_ok();
    tm_prog = 1'b1;
    repeat (30) @(negedge clk);
    tm_prog = 1'b0;
    repeat (3) @(negedge clk);
    expect_unwritten("after a test of the program memory alone");
    // A reloaded program runs.
    load_program(program_words);
    run_ok();
    access_at_test_start();
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    errors = 0;
    done = 1'b0;
    wrap_checking = 1'b0;
    w_mode = 1'b0;
    f_we = 1'b0;
    t_we = 1'b0;
    tm_prog = 1'b0;
    tm_cap = 1'b0;
    tport_idle();
    cmd_bus.frame_start = 1'b0;
    cmd_bus.tx_load = 1'b0;
    cmd_bus.rx_valid = 1'b0;
    cmd_bus.rx_byte = '0;
    cmd_bus.frame_end = 1'b0;
    cmd_bus.frame_error = 1'b0;
    foreach (known_prog[i]) known_prog[i] = 1'b0;
    foreach (known_cap[i]) known_cap[i] = 1'b0;
    foreach (known_small[i]) known_small[i] = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    wrapper_test();
    core_test();
    if (errors == 0) begin
      done = 1'b1;
    end else begin
      $display("FAIL tb_ram_test_port: %0d errors", errors);
      $fatal(1, "tb_ram_test_port failed");
    end
  end

endmodule
