// Core hook scenarios of tb_sys (sequencer specification, section 17): the
// external stop request, the time-load port and memory test, driven at the
// system top's hook wiring where a companion block will drive them, with
// the model following the same requests on every cycle. They stand in for
// the companions until those drive the hooks themselves.

// A one-cycle pulse on a hook wire: high from this falling edge to the
// next, so the edge between samples it once.
task automatic hook_stop_pulse();
  @(negedge clk);
  hook_stop_forced = 1'b1;
  force u_dut.ext_stop = 1'b1;
  @(negedge clk);
  release u_dut.ext_stop;
  hook_stop_forced = 1'b0;
endtask

task automatic hook_tload_pulse(input logic [31:0] coarse, input logic [15:0] fine);
  force u_dut.tload_bus.load_coarse = coarse;
  force u_dut.tload_bus.load_fine = fine;
  force u_dut.tload_bus.load = 1'b1;
  @(negedge clk);
  release u_dut.tload_bus.load;
  release u_dut.tload_bus.load_coarse;
  release u_dut.tload_bus.load_fine;
endtask

// SEL CH1; LOOP 30: SAMPLE, TSTAMP, DACW, CAL on, WAIT_TRIG 40, CAL off,
// CMPW, WAIT n; HALT: every kind of instruction for a stop to cut.
task automatic hooks_stop_program(input int unsigned wait_n);
  logic [23:0] words[$];
  words = '{
      24'h400001,
      24'hCA001E,
      24'h500000,
      24'h900001,
      24'h601234,
      24'h900003,
      24'h200028,
      24'h900002,
      24'h700100,
      24'h803F00,
      {4'h1, 20'(wait_n)},
      24'hA00000,
      24'h900000
  };
  spi.load_program(words);
endtask

// External stop request: pulses at random points of a running program
// (state STOPPED, every ABORT rule), a request held across a RUN, a
// request with no program running.
task automatic scn_hooks_ext_stop();
  int unsigned stopped;
  int unsigned aborted;
  stopped = 0;
  aborted = 0;
  hooks_stop_program(7);
  for (int run = 0; run < 40; run++) begin
    spi.command(CMD_RUN);
    wait_cycles($urandom_range(1200));
    if (run % 2 == 0) begin
      if (running) hook_stop_pulse();
    end else begin
      // An SPI ABORT with the request near its byte cycle (the third edge
      // after the rise of its last bit): ABORT wins in the same cycle.
      fork
        spi.command(CMD_ABORT);
        begin
          @(u_spi.cmd_rise_count);
          wait_cycles($urandom_range(3));
          hook_stop_pulse();
        end
      join
    end
    wait_not_running();
    if (elver_model_state() == STATE_STOPPED) stopped++;
    if (elver_model_state() == STATE_ABORTED) aborted++;
    spi.command(CMD_READ_STATUS);
  end
  $display("tb_sys:hooks_ext_stop: %0d runs STOPPED, %0d ABORTED", stopped, aborted);
  if (stopped < 10 || aborted < 5) fail("too few runs stopped by the request or by ABORT");
  // Held high: the program stops one edge after its first issue edge.
  hook_stop_forced = 1'b1;
  force u_dut.ext_stop = 1'b1;
  wait_cycles(20);
  spi.command(CMD_RUN);
  wait_cycles(20);
  if (running) fail("a stop request held high let the program run");
  if (elver_model_state() != STATE_STOPPED) fail("the held request did not leave STOPPED");
  release u_dut.ext_stop;
  hook_stop_forced = 1'b0;
  // Not running: no effect.
  hook_stop_pulse();
  spi.command(CMD_CLEAR_FLAGS);
endtask

// Time-load port: loads at random times and values around the WAIT_TIME
// targets of the program (onto, just before and just past them), loads in
// the cycle of a host LOAD_TIME (host wins) and on a prescaler wrap.
task automatic scn_hooks_tload();
  logic [23:0] words[$];
  logic [15:0] near[$];
  int unsigned lost;
  int unsigned late;
  lost = 0;
  late = 0;
  // SEL CH0; LOOP 40: WAIT_TIME 0x0010, TSTAMP, WAIT_TIME 0x8010, SAMPLE,
  // TSTAMP; HALT.
  words = '{
      24'h400000,
      24'hC60028,
      24'h300010,
      24'h900001,
      24'h308010,
      24'h500000,
      24'h900001,
      24'hA00000,
      24'h900000
  };
  spi.load_program(words);
  near = '{
      16'h000E,
      16'h000F,
      16'h0010,
      16'h0011,
      16'h0040,
      16'h800E,
      16'h800F,
      16'h8010,
      16'h8011,
      16'h8040,
      16'h7FFF
  };
  spi.command(CMD_RUN);
  fork
    begin
      // A port load in the cycle of every host LOAD_TIME: lost.
      forever begin
        @(negedge clk);
        if (u_dut.tload_bus.host_load === 1'b1) begin
          lost++;
          hook_tload_pulse($urandom, $urandom);
        end
      end
    end
    begin
      for (int load = 0; load < 300; load++) begin
        wait_cycles($urandom_range(900, 20));
        hook_tload_pulse($urandom, near[$urandom_range(near.size()-1)]);
        if (load % 25 == 0) begin
          byte unsigned tx[$];
          byte unsigned rx[$];
          tx = '{
              CMD_LOAD_TIME,
              8'($urandom),
              8'($urandom),
              8'($urandom),
              8'($urandom),
              near[$urandom_range(near.size()-1)] >> 8,
              8'h0F
          };
          spi.frame(tx, rx);
        end
        if ((elver_model_flags() & 32'h2) != 0) begin
          late++;
          spi.command(CMD_CLEAR_FLAGS);
        end
        if (load % 10 == 0) spi.command(CMD_READ_STATUS);
        if (!running) begin
          spi.command(CMD_CLEAR_FIFO);
          spi.command(CMD_RUN);
        end
      end
    end
  join_any
  disable fork;
  $display("tb_sys:hooks_tload: %0d port loads lost to a host load, %0d LATE", lost, late);
  if (lost < 10 || late < 5) fail("too few lost port loads or LATE waits");
  spi.command(CMD_ABORT);
  // A load on a prescaler wrap: the tick is lost.
  for (int load = 0; load < 8; load++) begin
    while (u_dut.tload_bus.presc !== 10'd749) @(negedge clk);
    hook_tload_pulse($urandom, $urandom);
    wait_cycles($urandom_range(100));
  end
endtask

// Memory test: test mode of either memory while the sequencer is not
// running; host frames during it (BUSY), a RUN right after it, a STREAM
// frame cut by it, and the program lost.
task automatic scn_hooks_mem_test();
  logic [23:0] words[$];
  logic [39:0] records[$];
  int unsigned refused;
  int unsigned unwritten;
  // SEL CH3; LOOP 20: SAMPLE; HALT.
  words = '{24'h400003, 24'hC20014, 24'h500000, 24'hA00000, 24'h900000};
  refused = 0;
  unwritten = 0;
  for (int round = 0; round < 12; round++) begin
    bit cap_side;
    spi.load_program(words);
    spi.command(CMD_RUN);
    wait_not_running();
    cap_side = round % 2;
    fork
      begin
        // Records taken by a stream as memory test begins are gone.
        if (round % 3 == 0) spi.stream(8, records);
      end
      begin
        wait_cycles(round % 3 == 0 ? 300 + $urandom_range(400) : 10);
        if (cap_side) force u_dut.mtest_cap_bus.test_mode = 1'b1;
        else force u_dut.mtest_prog_bus.test_mode = 1'b1;
      end
    join
    spi.write_word(2, 24'h900000);
    spi.command(CMD_READ_STATUS);
    begin
      logic [23:0] word;
      spi.read_word(0, word);
    end
    // RUN with its byte cycle around the end of memory test: the byte
    // cycle is the third edge after the rise of the command byte's last
    // bit, the test ends zero to four cycles after that rise.
    fork
      spi.command(CMD_RUN);
      begin
        @(u_spi.cmd_rise_count);
        wait_cycles($urandom_range(4));
        if (cap_side) release u_dut.mtest_cap_bus.test_mode;
        else release u_dut.mtest_prog_bus.test_mode;
      end
    join
    wait_not_running();
    if (elver_model_state() == STATE_ERROR && elver_model_err_code() == 4) unwritten++;
    else refused++;
    spi.command(CMD_READ_STATUS);
    spi.command(CMD_CLEAR_FLAGS);
  end
  $display("tb_sys:hooks_mem_test: %0d RUNs refused around the end of memory test, %0d UNWRITTEN",
           refused, unwritten);
  if (refused == 0 || unwritten == 0) fail("the RUNs around the end of memory test missed a case");
endtask

task automatic run_hooks(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO hooks_ext_stop");
    $display("SCENARIO hooks_tload");
    $display("SCENARIO hooks_mem_test");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "hooks_ext_stop": scn_hooks_ext_stop();
    "hooks_tload": scn_hooks_tload();
    "hooks_mem_test": scn_hooks_mem_test();
    default: found = 1'b0;
  endcase
endtask
