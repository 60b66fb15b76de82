// Memory test flush against taken capture records on tb_sys: BIST starts
// over APB in the drain engine's commit cycles, during its remainder
// transaction and while a STREAM frame holds a taken record; after each,
// capture through the drain engine and through the host, every record
// compared with the model (specification, sections 8, 12 and 17).

localparam logic [31:0] MF_RING_BASE = 32'h0001_0000;
localparam int unsigned MF_RING_SLOTS = 8;
localparam logic [31:0] MF_IDLE_TIME = 32'd1000;
// BIST CFG: capture memory, solid background (641 test-mode cycles).
localparam logic [31:0] MF_BIST_CFG = 32'h12;
localparam logic [31:0] MF_BIST_START = 32'h1;
localparam int unsigned MF_STATUS_OWNER = 3;
localparam int unsigned MF_BIST_CAP_PASS = 5;
// The first program's records, and the second's.
localparam int unsigned MF_FIRST_RECORDS = 6;
localparam int unsigned MF_SECOND_RECORDS = 10;
// A record is two 32-bit words: two SINGLE writes in a remainder.
localparam int unsigned MF_BEATS_PER_RECORD = 2;
// Host streaming: the status summary takes the first two bytes of a frame.
localparam int unsigned MF_STREAM_HEAD = 2;
localparam int unsigned MF_RECORD_BYTES = 5;
localparam int unsigned MF_LIMIT = 100000;

// ------------------------------------------------- bus observation
// Data phases that ended OKAY, counted on the edge that ends them (the bus
// of the cycle before the edge), and the drain engine's commits of the
// cycle before the last edge: read at a falling edge by the scenarios.
int unsigned mf_okay_beats = 0;
logic        mf_data_phase_q = 1'b0;

always @(posedge clk) begin
  if (!rst_n) begin
    mf_data_phase_q <= 1'b0;
  end else if (ahb_hready) begin
    if (mf_data_phase_q && ahb_hresp == RESP_OKAY) mf_okay_beats <= mf_okay_beats + 1;
    mf_data_phase_q <= ahb_htrans[1];
  end
end

// Only the start given by +flush_only=N (1 = the first) runs; 0 runs all.
int unsigned mf_only = 0;

// ----------------------------------------------------------- helpers
// SEL CH2; LOOP 6 { SAMPLE; WAIT 2 }; HALT: six records, one every 20
// cycles.
function automatic void mf_first_program(output logic [23:0] words[$]);
  words = '{24'h400002, 24'hC30006, 24'h500000, 24'h100002, 24'hA00000, 24'h900000};
endfunction

// SEL CH3; LOOP 10 { SAMPLE; WAIT 7 }; HALT: ten records.
function automatic void mf_second_program(output logic [23:0] words[$]);
  words = '{24'h400003, 24'hC3000A, 24'h500000, 24'h100007, 24'hA00000, 24'h900000};
endfunction

// While the drain engine may own the FIFO it takes records that the model's
// FIFO keeps: CAP_AVAIL and the MISO bytes are left out.
task automatic mf_drain_view();
  compare_mask = ~MASK_SPI & ~(pins_t'(1) << PIN_CAP_AVAIL);
  check_miso   = 1'b0;
endtask

// With both FIFOs empty (after a memory test or a CLEAR_FIFO) and the host
// owning the FIFO, CAP_AVAIL and every streamed MISO byte are compared again.
task automatic mf_host_view();
  compare_mask = ~MASK_SPI;
  check_miso   = 1'b1;
endtask

// Drain engine and BIST set-up of the scenarios: the ring of 8 slots at
// 0x10000, IDLE_TIME 1000, EN (and OWNER); BIST CFG 0x12; an AHB slave with
// no wait state, no RETRY and the grant in the cycle of HBUSREQ.
task automatic mf_setup(input bit drain_owner);
  ring_slots = MF_RING_SLOTS;
  ring_base = MF_RING_BASE;
  retry_pm = 0;
  ahb_wait_max = 0;
  grant_delay_max = 0;
  next_seq = 0;
  void'($value$plusargs("flush_only=%d", mf_only));
  mb_start();
  spi.timing = SPI_GRID;
  apb_write(REG_RING_BASE, MF_RING_BASE);
  apb_write(REG_RING_SIZE, 32'(MF_RING_SLOTS));
  apb_write(REG_IDLE_TIME, MF_IDLE_TIME);
  apb_write(MB_BASE + 16'(MB_CFG), MF_BIST_CFG);
  // CTRL: EN, and OWNER with drain_owner.
  mf_set_owner(drain_owner);
  if (drain_owner) mf_drain_view();
  else mf_host_view();
endtask

// CTRL.OWNER, and the wait for the owner switch (STATUS.OWNER).
task automatic mf_set_owner(input bit drain_owner);
  logic [31:0] status;
  int unsigned tries;
  apb_write(REG_CTRL, drain_owner ? (CTRL_EN | CTRL_OWNER) : CTRL_EN);
  tries = 0;
  do begin
    apb_read(REG_STATUS, status);
    tries++;
  end while (status[MF_STATUS_OWNER] != drain_owner && tries < 100);
  if (status[MF_STATUS_OWNER] != drain_owner)
    fail($sformatf("STATUS.OWNER did not become %0d", drain_owner));
endtask

// A STREAM frame of count records over spi_frame (with check_miso every
// MISO byte is the byte the model offered); valid records go to
// host_records, the others must be all zero.
task automatic mf_stream(input int unsigned count, output logic [39:0] recs[$]);
  logic [7:0] tx[$];
  logic [7:0] rx[$];
  tx.push_back(CMD_STREAM);
  repeat (MF_STREAM_HEAD - 1 + MF_RECORD_BYTES * count) tx.push_back(8'h00);
  spi_frame(tx, 0, 0, rx);
  recs.delete();
  for (int r = 0; r < int'(count); r++) begin
    logic [39:0] rec;
    for (int k = 0; k < int'(MF_RECORD_BYTES); k++) begin
      rec = {rec[31:0], rx[MF_STREAM_HEAD+MF_RECORD_BYTES*r+k]};
    end
    recs.push_back(rec);
  end
  keep_streamed(recs);
endtask

// Records of the current host frame whose first byte has been loaded
// (the host took the record at that load).
function automatic int mf_records_loaded();
  if (spi_taken.size() <= MF_STREAM_HEAD) return 0;
  return (spi_taken.size() - MF_STREAM_HEAD + MF_RECORD_BYTES - 1) / MF_RECORD_BYTES;
endfunction

// An APB write whose access phase is the given cycle, called at a falling
// edge: its setup phase may be the cycle of the call.
task automatic mf_apb_write_at(input logic [15:0] addr, input logic [31:0] data,
                               input int unsigned access_cycle);
  while (cycle + 1 < access_cycle) @(negedge clk);
  if (cycle + 1 != access_cycle)
    fail($sformatf("APB write %h missed cycle %0d", addr, access_cycle));
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = addr;
  apb_pwdata = data;
  @(negedge clk);
  apb_penable = 1'b1;
  #1;
  if (apb_pslverr) fail($sformatf("APB write %h = %h refused", addr, data));
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
endtask

// Until count OKAY data phases have ended since base; returns at the
// falling edge after the edge that ended the last of them.
task automatic mf_wait_beats(input int unsigned base, input int unsigned count);
  int unsigned guard;
  guard = 0;
  do begin
    @(negedge clk);
    guard++;
  end while (mf_okay_beats - base < count && guard < MF_LIMIT);
  if (guard >= MF_LIMIT) fail($sformatf("%0d OKAY data phases never ended", count));
endtask

// The end of a test: BIST STATUS (against the BIST reference) with BUSY low
// and the capture memory passed; the FIFO empty.
task automatic mf_after_test(input string phase);
  logic [31:0] rdata;
  mb_wait_done(5000);
  apb_read_expect(MB_BASE + 16'(MB_STATUS), "STATUS after the test", rdata);
  if (rdata[0] || !rdata[MF_BIST_CAP_PASS])
    fail($sformatf("%s: BIST STATUS %h, not BUSY and capture memory passed expected", phase, rdata
         ));
  apb_read(REG_FIFO_STAT, rdata);
  if (rdata[22:16] != 0 || cap_avail)
    fail($sformatf("%s: FIFO level %0d after the memory test", phase, rdata[22:16]));
endtask

// Capture through the drain engine after a test: RING_RD := RING_WR, the
// second program loaded and run; the ten records reach the ring with the
// next sequence numbers.
task automatic mf_drain_capture(input string phase);
  logic [23:0] words[$];
  logic [31:0] wr;
  logic [31:0] rd;
  mf_set_owner(1'b1);
  mf_drain_view();
  read_ring();
  apb_read(REG_RING_WR, wr);
  apb_read(REG_RING_RD, rd);
  if (wr != rd) fail($sformatf("%s: RING_RD %h after the move to RING_WR %h", phase, rd, wr));
  mf_second_program(words);
  companion_program(words);
  spi.command(CMD_RUN);
  wait_cycles(2);
  wait_not_running();
  wait_drain_idle();
  if (model_records.size() != MF_SECOND_RECORDS)
    fail($sformatf("%s: %0d model records", phase, model_records.size()));
  if (ring_records.size() != MF_SECOND_RECORDS)
    fail($sformatf(
         "%s: %0d records in the ring, %0d expected", phase, ring_records.size(), MF_SECOND_RECORDS
         ));
  compare_records(phase, 0);
endtask

// Capture through the host: the owner to the host, with sync_fifo a
// CLEAR_FIFO (the model's FIFO keeps what the drain engine took), the
// second program loaded and run; STREAM frames during and after the run.
task automatic mf_host_capture(input string phase, input bit sync_fifo);
  logic [23:0] words[$];
  logic [39:0] recs [$];
  mf_set_owner(1'b0);
  if (sync_fifo) spi.command(CMD_CLEAR_FIFO);
  mf_host_view();
  mf_second_program(words);
  companion_program(words);
  spi.command(CMD_RUN);
  mf_stream(MF_SECOND_RECORDS + 4, recs);
  wait_not_running();
  mf_stream(4, recs);
  if (model_records.size() != MF_SECOND_RECORDS)
    fail($sformatf("%s: %0d model records", phase, model_records.size()));
  compare_records(phase, MF_SECOND_RECORDS);
endtask

// The first program run with the drain engine owning the FIFO: RUN, and
// the return at the falling edge after the edge e that ends the remainder
// transaction's data phase number beats (all of them: the last, OKAY).
task automatic mf_first_run_drain(input int unsigned beats, output int unsigned base);
  logic [23:0] words[$];
  mf_first_program(words);
  companion_program(words);
  base = mf_okay_beats;
  spi.command(CMD_RUN);
  mf_wait_beats(base, beats);
endtask

// ------------------------------------------------------------ scenarios
// The start's access phase in cycle e+1, e+2 and e+3 after the edge e that
// ends the remainder's last data phase OKAY: the drain engine's commits are
// high in cycles e .. e+5, so in the first test-mode cycle four, three and
// two of them are still to come. The ring keeps the six records; the FIFO
// is empty after the test.
task automatic scn_mbist_flush_drain_commits();
  int unsigned base;
  int unsigned e;
  int unsigned commits_before;
  mf_setup(1'b1);
  for (int offset = 1; offset <= 3; offset++) begin
    string phase;
    if (mf_only != 0 && mf_only != offset) continue;
    phase = $sformatf("start in cycle e+%0d", offset);
    mf_first_run_drain(MF_BEATS_PER_RECORD * MF_FIRST_RECORDS, base);
    e = cycle;
    commits_before = 0;
    fork
      begin
        int unsigned guard;
        guard = 0;
        while (!hook_mem_test && guard < 100) begin
          if (u_dut.drain_bus.commit) commits_before++;
          @(negedge clk);
          guard++;
        end
      end
      mf_apb_write_at(MB_BASE + 16'(MB_CTRL), MF_BIST_START, e + offset);
    join
    if (!mbr_busy) fail($sformatf("%s: the BIST start was not accepted", phase));
    $display("tb_sys:%s: %s: e = %0d, start at %0d, %0d commits before the test, %0d to come",
             scenario, phase, e, mbr_start_cycle, commits_before,
             MF_FIRST_RECORDS - commits_before);
    // Commits in cycles e .. e+5 (drain engine specification, section 6).
    if (commits_before != offset + 1)
      fail($sformatf(
           "%s: %0d commits before the first test-mode cycle, %0d expected",
           phase,
           commits_before,
           offset + 1
           ));
    mf_after_test(phase);
    if (model_records.size() != MF_FIRST_RECORDS)
      fail($sformatf("%s: %0d model records", phase, model_records.size()));
    read_ring();
    compare_records({phase, ": first program"}, 0);
    mf_drain_capture({phase, ": drain capture"});
    mf_host_capture({phase, ": host capture"}, 1'b1);
    mf_set_owner(1'b1);
    mf_drain_view();
    wait_drain_idle();
  end
endtask

// The start while the remainder transaction is on the bus: after its first
// OKAY data phase, and with its last data phase in the first test-mode
// cycle. The transaction runs to its end but is void: nothing is committed,
// RING_WR and WRITTEN keep their values, the six sequence numbers stay used.
task automatic scn_mbist_flush_drain_xfer();
  int unsigned beats;
  int unsigned after_beats[2];
  int unsigned base;
  int unsigned beats_at_test;
  logic [31:0] wr_before;
  logic [31:0] written_before;
  logic [31:0] seq_before;
  logic [31:0] value;
  beats = MF_BEATS_PER_RECORD * MF_FIRST_RECORDS;
  after_beats = '{1, beats - 3};
  mf_setup(1'b1);
  foreach (after_beats[i]) begin
    string phase;
    if (mf_only != 0 && mf_only != i + 1) continue;
    phase = $sformatf("start after data phase %0d of %0d", after_beats[i], beats);
    apb_read(REG_RING_WR, wr_before);
    apb_read(REG_WRITTEN, written_before);
    apb_read(REG_SEQ, seq_before);
    mf_first_run_drain(after_beats[i], base);
    // The setup phase in this cycle, the access phase in the next.
    fork
      begin
        int unsigned guard;
        guard = 0;
        while (!hook_mem_test && guard < 100) begin
          @(negedge clk);
          guard++;
        end
        beats_at_test = mf_okay_beats - base;
      end
      mf_apb_write_at(MB_BASE + 16'(MB_CTRL), MF_BIST_START, cycle + 1);
    join
    $display("tb_sys:%s: %s: %0d data phases ended before the first test-mode cycle", scenario,
             phase, beats_at_test);
    if (beats_at_test >= beats)
      fail($sformatf("%s: the transaction had ended before the test", phase));
    mf_after_test(phase);
    if (mf_okay_beats - base != beats)
      fail($sformatf(
           "%s: %0d data phases, the transaction runs to its end: %0d expected",
           phase,
           mf_okay_beats - base,
           beats
           ));
    if (model_records.size() != MF_FIRST_RECORDS)
      fail($sformatf("%s: %0d model records", phase, model_records.size()));
    // The void transaction commits nothing (drain engine specification,
    // section 6); its records keep their sequence numbers used (section 4).
    apb_read(REG_RING_WR, value);
    if (value != wr_before) fail($sformatf("%s: RING_WR %h, was %h", phase, value, wr_before));
    apb_read(REG_WRITTEN, value);
    if (value != written_before)
      fail($sformatf("%s: WRITTEN %0d, was %0d", phase, value, written_before));
    apb_read(REG_RING_LEVEL, value);
    if (value != 0) fail($sformatf("%s: RING_LEVEL %0d after a void transaction", phase, value));
    apb_read(REG_SEQ, value);
    if (value != seq_before + MF_FIRST_RECORDS)
      fail($sformatf("%s: SEQ %0d, %0d expected", phase, value, seq_before + MF_FIRST_RECORDS));
    model_records.delete();
    next_seq = next_seq + MF_FIRST_RECORDS;
    mf_drain_capture({phase, ": drain capture"});
    mf_host_capture({phase, ": host capture"}, 1'b1);
    mf_set_owner(1'b1);
    mf_drain_view();
    wait_drain_idle();
  end
endtask

// The first program's six records streamed by the host (the host owns the
// FIFO; the model sees every byte), the start after the first byte of
// record held has been loaded: the host holds that record taken. With
// owner_move, CTRL.OWNER gives the FIFO to the drain engine during the
// test. The host gets records 0 .. held, the last one whole; every later
// record of the frame is all zero. slow: SCK 1.67 MHz, so that the next
// record's first byte comes after the test's end.
task automatic mf_stream_start(input string phase, input int unsigned held,
                               input int unsigned count, input bit owner_move, input bit slow);
  logic [23:0] words[$];
  logic [39:0] recs[$];
  int unsigned loaded_at_start;
  int unsigned loaded_at_end;
  int saved_timing;
  int unsigned frames;
  mf_first_program(words);
  companion_program(words);
  spi.command(CMD_RUN);
  wait_cycles(2);
  wait_not_running();
  wait_cycles(40);
  if (model_records.size() != MF_FIRST_RECORDS)
    fail($sformatf("%s: %0d model records", phase, model_records.size()));
  saved_timing = spi.timing;
  if (slow) begin
    spi.timing = SPI_OFFGRID;
    spi.period_ns = 600.0;
  end
  frames = u_spi.frame_count;
  fork
    mf_stream(count, recs);
    begin
      logic [31:0] status;
      // The frame has begun and the bench has seen its start.
      wait (u_spi.frame_count != frames);
      wait_cycles(10);
      while (mf_records_loaded() < int'(held) + 1) @(negedge clk);
      wait_cycles(20);
      loaded_at_start = mf_records_loaded();
      mf_apb_write_at(MB_BASE + 16'(MB_CTRL), MF_BIST_START, cycle + 1);
      if (!mbr_busy) fail($sformatf("%s: the BIST start was not accepted", phase));
      if (owner_move) begin
        apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
        do apb_read(REG_STATUS, status); while (!status[MF_STATUS_OWNER] && mbr_busy);
        if (!mbr_busy) fail($sformatf("%s: the owner did not move during the test", phase));
      end
      mb_wait_done(5000);
      loaded_at_end = mf_records_loaded();
    end
  join
  spi.timing = saved_timing;
  spi.set_default_rate();
  $display("tb_sys:%s: %s: record %0d taken at the start, %0d records begun at the test's end",
           scenario, phase, loaded_at_start - 1, loaded_at_end);
  if (loaded_at_start != held + 1)
    fail($sformatf("%s: the start fell in record %0d, %0d wanted", phase, loaded_at_start - 1, held
         ));
  if (slow && loaded_at_end != held + 1)
    fail($sformatf("%s: the next record began before the test's end", phase));
  mf_after_test(phase);
  // Records 0 .. held reached the host, the held one whole; the rest went
  // with the flush (specification, section 12).
  if (host_records.size() != held + 1)
    fail($sformatf(
         "%s: the host got %0d records, %0d expected", phase, host_records.size(), held + 1));
  foreach (host_records[i])
    if (i < model_records.size() && host_records[i] != model_records[i])
      fail($sformatf(
           "%s: streamed record %0d is %h, the model's %h",
           phase,
           i,
           host_records[i],
           model_records[i]
           ));
  $display("phase %s: %0d records to the host, %0d cleared", phase, host_records.size(),
           int'(model_records.size()) - int'(host_records.size()));
  model_records.delete();
  host_records.delete();
endtask

// The start while a STREAM frame holds record 2; CTRL.OWNER moves the FIFO
// to the drain engine during the test; then capture through the drain
// engine and through the host.
task automatic scn_mbist_flush_stream_owner();
  mf_setup(1'b0);
  mf_stream_start("owner moved during the test", 2, 8, 1'b1, 1'b0);
  mf_drain_capture("owner moved: drain capture");
  mf_host_capture("owner moved: host capture", 1'b1);
endtask

// The start while a STREAM frame holds a record, the owner left on the
// host, which reads on: the same frame continues and later frames follow.
// Once with a slow SCK (the held record's frame reaches its next record
// after the test), once on the grid (the next record comes during the
// test). Then capture through the host and through the drain engine.
task automatic scn_mbist_flush_stream_host();
  mf_setup(1'b0);
  for (int run = 1; run <= 2; run++) begin
    string phase;
    if (mf_only != 0 && mf_only != run) continue;
    phase = run == 1 ? "slow frame" : "grid frame";
    if (run == 1) mf_stream_start(phase, 1, 4, 1'b0, 1'b1);
    else mf_stream_start(phase, 2, 8, 1'b0, 1'b0);
    mf_host_capture({phase, ": host capture"}, 1'b0);
    mf_drain_capture({phase, ": drain capture"});
    mf_set_owner(1'b0);
    spi.command(CMD_CLEAR_FIFO);
    mf_host_view();
  end
endtask

task automatic run_mbist_flush(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO mbist_flush_drain_commits");
    $display("SCENARIO mbist_flush_drain_xfer");
    $display("SCENARIO mbist_flush_stream_owner");
    $display("SCENARIO mbist_flush_stream_host");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "mbist_flush_drain_commits": scn_mbist_flush_drain_commits();
    "mbist_flush_drain_xfer": scn_mbist_flush_drain_xfer();
    "mbist_flush_stream_owner": scn_mbist_flush_stream_owner();
    "mbist_flush_stream_host": scn_mbist_flush_stream_host();
    default: found = 1'b0;
  endcase
  if (found) $display("RETRY responses %0d, ERROR responses %0d", seen_retry, seen_error);
endtask
