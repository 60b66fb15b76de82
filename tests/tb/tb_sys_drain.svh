// Drain engine scenarios of tb_sys: a program loaded over SPI captures
// samples and time stamps, the drain engine writes them to the AHB memory
// model; every model record appears once, in the ring or in the host stream
// (drain engine specification, sections 4, 6 and 10).

// Drain engine registers (drain engine specification, section 3).
localparam logic [15:0] REG_CTRL = 16'h000;
localparam logic [15:0] REG_STATUS = 16'h004;
localparam logic [15:0] REG_IDLE_TIME = 16'h008;
localparam logic [15:0] REG_IRQ_EN = 16'h00C;
localparam logic [15:0] REG_IRQ_STATUS = 16'h014;
localparam logic [15:0] REG_RING_BASE = 16'h018;
localparam logic [15:0] REG_RING_SIZE = 16'h01C;
localparam logic [15:0] REG_RING_WR = 16'h020;
localparam logic [15:0] REG_RING_RD = 16'h024;
localparam logic [15:0] REG_RING_LEVEL = 16'h028;
localparam logic [15:0] REG_SEQ = 16'h02C;
localparam logic [15:0] REG_WRITTEN = 16'h030;
localparam logic [15:0] REG_ERR_ADDR = 16'h034;
localparam logic [15:0] REG_FIFO_STAT = 16'h038;
localparam logic [31:0] CTRL_EN = 32'h1;
localparam logic [31:0] CTRL_OWNER = 32'h2;
localparam logic [31:0] CTRL_ERR_CLR = 32'h8;
localparam logic [31:0] RING_BASE = 32'h0040_0000;


// Host streaming: the valid records of a frame are kept; every other one
// must be all zero.
logic [35:0] host_records[$];
int unsigned host_zero_records = 0;
task automatic keep_streamed(input logic [39:0] recs[$]);
  foreach (recs[r]) begin
    if (recs[r][35]) host_records.push_back({recs[r][39:36], recs[r][31:0]});
    else begin
      host_zero_records++;
      if (recs[r] != '0)
        fail($sformatf("streamed record %h without VALID is not all zero", recs[r]));
    end
  end
endtask

// One frame of count records.
task automatic stream(int unsigned count);
  logic [39:0] recs[$];
  spi.stream(count, recs);
  keep_streamed(recs);
endtask

// -------------------------------------------- ring read by software
// Every record in the ring, in order: {tag, flags, sequence, payload}.
logic [63:0] ring_records[$];
int unsigned ring_slots = 64;
logic [31:0] ring_base = RING_BASE;
task automatic read_ring();
  logic [31:0] level, rd, word0, word1;
  int unsigned idx;
  bit wrap;
  apb_read(REG_RING_LEVEL, level);
  apb_read(REG_RING_RD, rd);
  idx  = rd[15:0];
  wrap = rd[16];
  for (int i = 0; i < int'(level); i++) begin
    word0 = mem.exists(ring_base + 8 * idx) ? mem[ring_base+8*idx] : 32'hxxxx_xxxx;
    word1 = mem.exists(ring_base + 8 * idx + 4) ? mem[ring_base+8*idx+4] : 32'hxxxx_xxxx;
    ring_records.push_back({word0, word1});
    idx++;
    if (idx == 8 * ring_slots) begin
      idx  = 0;
      wrap = !wrap;
    end
  end
  if (level != 0) apb_write(REG_RING_RD, {15'b0, wrap, 16'(idx)});
endtask

task automatic wait_drain_idle();
  logic [31:0] status;
  int unsigned tries = 0;
  do begin
    repeat (50) @(negedge clk);
    read_ring();
    apb_read(REG_STATUS, status);
    tries++;
  end while ((status[0] || status[4] || cap_avail) && tries < 2000);
  if (tries >= 2000) fail("the drain engine never became idle");
  read_ring();
endtask

// Every model record, in order, appears once: in the ring (VALID, the
// next sequence number, DROPPED clear) or in the host stream.
int unsigned next_seq = 0;
task automatic compare_records(string phase, int unsigned expect_host_min);
  int unsigned from_ring = 0, from_host = 0;
  while (model_records.size() > 0) begin
    logic [35:0] want;
    want = model_records.pop_front();
    if (ring_records.size() > 0 && ring_records[0][63:60] == want[35:32]
          && ring_records[0][31:0] == want[31:0]) begin
      logic [63:0] got;
      got = ring_records.pop_front();
      if (got[59:56] != 4'b1000)
        fail($sformatf("%s: ring record flags %b, VALID only expected", phase, got[59:56]));
      if (got[55:32] != 24'(next_seq))
        fail($sformatf("%s: ring record sequence %0d, %0d expected", phase, got[55:32], next_seq));
      next_seq = got[55:32] + 1;
      from_ring++;
    end else if (host_records.size() > 0 && host_records[0] == want) begin
      void'(host_records.pop_front());
      from_host++;
    end else begin
      fail($sformatf(
           "%s: model record tag %0d payload %h missing (ring next %h, host next %h)",
           phase,
           want[35:32],
           want[31:0],
           ring_records.size() ? ring_records[0] : 64'h0,
           host_records.size() ? host_records[0] : 36'h0
           ));
      break;
    end
  end
  if (ring_records.size() != 0 || host_records.size() != 0)
    fail($sformatf(
         "%s: %0d ring and %0d host records not from the model",
         phase,
         ring_records.size(),
         host_records.size()
         ));
  if (from_host < expect_host_min)
    fail($sformatf(
         "%s: %0d records streamed to the host, at least %0d expected",
         phase,
         from_host,
         expect_host_min
         ));
  $display("phase %s: %0d records to memory, %0d to the host", phase, from_ring, from_host);
  model_records.delete();
  ring_records.delete();
  host_records.delete();
endtask

// After a host CLEAR_FIFO the ring holds the model records in order with
// those cleared left out; a cleared record that had been taken keeps its
// sequence number used (drain engine specification, section 4).
task automatic compare_subsequence(string phase);
  int unsigned skipped = 0, lost = 0, kept = 0;
  foreach (ring_records[i]) begin
    logic [63:0] got;
    bit found;
    got = ring_records[i];
    found = 1'b0;
    skipped = 0;
    while (model_records.size() > 0) begin
      logic [35:0] want;
      want = model_records.pop_front();
      if (got[63:60] == want[35:32] && got[31:0] == want[31:0]) begin
        found = 1'b1;
        break;
      end
      skipped++;
    end
    if (!found) begin
      fail($sformatf("%s: ring record %h is not a model record in order", phase, got));
      break;
    end
    if (got[59:56] != 4'b1000) fail($sformatf("%s: ring record flags %b", phase, got[59:56]));
    if (got[55:32] < 24'(next_seq) || got[55:32] - 24'(next_seq) > skipped)
      fail($sformatf(
           "%s: sequence %0d after %0d with %0d records cleared",
           phase,
           got[55:32],
           next_seq,
           skipped
           ));
    next_seq = got[55:32] + 1;
    lost += skipped;
    kept++;
  end
  lost += model_records.size();
  $display("phase %s: %0d records to memory, %0d cleared", phase, kept, lost);
  model_records.delete();
  ring_records.delete();
endtask

// SEL CH3; LOOP count: SAMPLE [WAIT gap]; ENDLOOP; TSTAMP; SEL HK1;
// SAMPLE; HALT.
function automatic void sample_program(int unsigned count, int unsigned gap,
                                       output logic [23:0] words[$]);
  words.delete();
  words.push_back(24'h400003);
  words.push_back({2'b11, 6'(gap > 0 ? 3 : 2), 16'(count)});
  words.push_back(24'h500000);
  if (gap > 0) words.push_back({4'h1, 20'(gap)});
  words.push_back(24'hA00000);
  words.push_back(24'h900001);
  words.push_back(24'h400009);
  words.push_back(24'h500000);
  words.push_back(24'h900000);
endfunction

task automatic scn_drain_b2b();
  logic [23:0] program_words[$];
  logic [31:0] value;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // Drain at the sequencer's maximum rate: back-to-back SAMPLE records.
  sample_program(300, 0, program_words);
  spi.load_program(program_words);
  spi.command(CMD_RUN);
  wait_not_running();
  wait_drain_idle();
  apb_read(REG_FIFO_STAT, value);
  if (value[24] || value[15:0] != 0) fail($sformatf("FIFO overflow: FIFO_STAT %h", value));
  apb_read(REG_IRQ_STATUS, value);
  if (!value[2]) fail("no FLUSH_DONE after the sequencer stopped");
  apb_write(REG_IRQ_STATUS, 32'h7);
  compare_records("back-to-back SAMPLE", 0);
endtask

task automatic scn_drain_owner();
  logic [23:0] program_words[$];
  logic [31:0] value;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // Owner switch while the host streams: the host takes the FIFO over in
  // the middle of the run and gives it back.
  sample_program(120, 60, program_words);
  spi.load_program(program_words);
  spi.command(CMD_RUN);
  repeat (2000) @(negedge clk);
  fork
    stream(150);
    begin
      repeat (1500) @(negedge clk);
      apb_write(REG_CTRL, CTRL_EN);
      repeat (4000) @(negedge clk);
      apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
    end
  join
  wait_not_running();
  wait_drain_idle();
  stream(4);
  compare_records("owner switch while streaming", 10);
  if (host_zero_records == 0) fail("the host never saw an all-zero record while the drain owned");
endtask

task automatic scn_drain_error();
  logic [23:0] program_words[$];
  logic [31:0] value;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // ERROR on a data phase: rewind, STATUS.ERROR and irq_o, then recovery
  // with ERR_CLR and nothing lost or repeated.
  sample_program(100, 100, program_words);
  spi.load_program(program_words);
  apb_write(REG_IRQ_STATUS, 32'h7);
  apb_write(REG_IRQ_EN, 32'h2);
  error_after = 37;
  spi.command(CMD_RUN);
  while (!irq) @(negedge clk);
  apb_read(REG_STATUS, value);
  if (!value[2]) fail("STATUS.ERROR not set after an ERROR response");
  apb_read(REG_ERR_ADDR, value);
  if (value < RING_BASE || value >= RING_BASE + 64 * ring_slots)
    fail($sformatf("ERR_ADDR %h outside the ring", value));
  repeat (300) @(negedge clk);
  apb_write(REG_IRQ_STATUS, 32'h7);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
  wait_not_running();
  wait_drain_idle();
  if (seen_error == 0) fail("no ERROR response was given");
  compare_records("drain ERROR and recovery", 0);
endtask

task automatic scn_drain_abort();
  logic [23:0] program_words[$];
  logic [31:0] value;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // ABORT in the middle of a run: the sequencer stop flushes the remainder
  // (drain engine specification, section 10).
  sample_program(60, 100, program_words);
  spi.load_program(program_words);
  spi.command(CMD_RUN);
  repeat (3000 + $urandom_range(200, 0)) @(negedge clk);
  spi.command(CMD_ABORT);
  if (running) fail("still running after ABORT");
  wait_drain_idle();
  apb_read(REG_IRQ_STATUS, value);
  if (!value[2]) fail("no FLUSH_DONE after ABORT");
  apb_write(REG_IRQ_STATUS, 32'h7);
  compare_records("ABORT", 0);
endtask

task automatic scn_drain_clear_fifo();
  logic [23:0] program_words[$];
  logic [31:0] value;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // Host CLEAR_FIFO while the engine collects: it reaches the engine as
  // cap_flush_i; the ring keeps the other records in order.
  sample_program(200, 0, program_words);
  spi.load_program(program_words);
  spi.command(CMD_RUN);
  repeat (1000 + $urandom_range(17, 0)) @(negedge clk);
  spi.command(CMD_CLEAR_FIFO);
  wait_not_running();
  wait_drain_idle();
  compare_subsequence("host CLEAR_FIFO");
endtask

task automatic scn_drain_full_ring();
  logic [23:0] program_words[$];
  logic [31:0] value;
  ring_slots = 1;
  apb_write(REG_RING_BASE, RING_BASE);
  apb_write(REG_RING_SIZE, ring_slots);
  apb_write(REG_IRQ_EN, 32'h6);
  apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  // Full ring of one slot, nothing read until the program ends: 8 records
  // in the ring, 64 in the FIFO, the rest dropped (sequencer
  // specification section 8), then every kept record in order.
  sample_program(100, 0, program_words);
  spi.load_program(program_words);
  spi.command(CMD_RUN);
  wait_not_running();
  repeat (200) @(negedge clk);
  apb_read(REG_FIFO_STAT, value);
  // 8 + 64 of the 103 records (100 samples, a TSTAMP pair and the HK
  // sample) are kept; the rest are dropped.
  if (!value[24] || value[15:0] != 103 - 72)
    fail($sformatf("full ring: FIFO_STAT %h, overflow and %0d dropped expected", value, 103 - 72));
  wait_drain_idle();
  while (model_records.size() > 72) void'(model_records.pop_back());
  compare_records("full ring", 0);
endtask

// The drain scenarios: the host's SPI frames on whole core cycles, the
// model's pins but CAP_AVAIL compared, MISO not (the drain engine owns the
// FIFO most of the time).
task automatic run_drain(input string name, input bit listing, inout bit found);
  static
  string
  names[] = '{
      "drain_b2b",
      "drain_owner",
      "drain_error",
      "drain_abort",
      "drain_clear_fifo",
      "drain_full_ring"
  };
  if (listing) begin
    foreach (names[i]) $display("SCENARIO %s", names[i]);
    return;
  end
  if (found || name.substr(0, 5) != "drain_") return;
  found = 1'b1;
  spi.timing = SPI_GRID;
  compare_mask = ~MASK_SPI & ~(pins_t'(1) << PIN_CAP_AVAIL);
  check_miso = 1'b0;
  case (name)
    "drain_b2b": scn_drain_b2b();
    "drain_owner": scn_drain_owner();
    "drain_error": scn_drain_error();
    "drain_abort": scn_drain_abort();
    "drain_clear_fifo": scn_drain_clear_fifo();
    "drain_full_ring": scn_drain_full_ring();
    default: found = 1'b0;
  endcase
  if (found) $display("RETRY responses %0d, ERROR responses %0d", seen_retry, seen_error);
endtask
