// JTAG scenarios of tb_sys: every host command over JTAG with the figures
// of the JTAG front end specification, section 10 (MEASURE lines for make
// jtag-latency), and SPI and JTAG frames colliding (section 9).

// Figures of the JTAG page, section "Figures", and the target of the
// elver-seq specification, section "Latency budgets".
localparam int unsigned RUN_EDGES = 4;
localparam int unsigned RUN_SEL_CH_EDGES = 5;
localparam int unsigned ABORT_EDGES = 4;
localparam int unsigned RUN_TARGET_EDGES = 6;
localparam int unsigned RANDOM_FRAMES = 2000;
// Status byte 3 flags and the summary's flag bit.
localparam int unsigned FLAG_FRAMING = 4;
localparam int unsigned FLAG_BUSY = 5;
localparam int unsigned FLAG_BAD_CMD = 6;
localparam int unsigned FLAG_COLLISION = 7;
// Program words, elver-seq specification section "Instruction set".
localparam logic [23:0] W_HALT = 24'h900000;
localparam logic [23:0] W_TSTAMP = 24'h900001;
localparam logic [23:0] W_CAL_OFF = 24'h900002;
localparam logic [23:0] W_CAL_ON = 24'h900003;
localparam logic [23:0] W_SAMPLE = 24'h500000;
localparam logic [23:0] W_ENDLOOP = 24'hA00000;
localparam logic [7:0] CMD_UNKNOWN = 8'h77;

task automatic scn_jtag_basic();
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;
  // IDCODE is the instruction after reset.
  begin
    logic bits[$];
    logic out [$];
    repeat (32) bits.push_back(1'b0);
    jtag_dr(bits, 1'b1, out);
    for (int i = 0; i < 32; i++) idcode_seen[i] = out[i];
    if (idcode_seen !== IDCODE_DEFAULT) fail($sformatf("IDCODE %h", idcode_seen));
  end
  jtag_ir(INSTR_CMD);

  // READ_ID and a program: SEL, SAMPLEs, TSTAMP, CAL, DACW, HALT.
  frame_of(CMD_READ_ID, 6);
  jtag_frame(tx_bytes, rx_bytes);
  if ({rx_bytes[2], rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== 32'h4553_0100) fail("READ_ID bytes");
  program_words = '{
      24'h100003,
      24'h400003,
      W_SAMPLE,
      W_SAMPLE,
      24'h400009,
      W_SAMPLE,
      W_TSTAMP,
      W_CAL_ON,
      24'h601234,
      W_CAL_OFF,
      W_HALT
  };
  load_program(program_words);
  read_status();
  if (status[0] !== 8'd0) fail("state not IDLE before RUN");

  // RUN: first pin action running_o (instruction 0 is a WAIT).
  run_and_measure(18, edges);
  $display("MEASURE jtag_run edges=%0d", edges);
  if (edges != RUN_EDGES || edges > RUN_TARGET_EDGES)
    fail($sformatf("RUN over JTAG: %0d edges, the JTAG page gives %0d", edges, RUN_EDGES));
  wait_not_running();
  read_status();
  if (status[0] !== 8'd2) fail("state not DONE after HALT");

  // Streaming with a rewind: five records (three samples and a TSTAMP
  // pair). A frame ending inside record 2 rewinds it; a frame ending
  // mid-byte is a framing error and rewinds too; then a full drain.
  frame_of(CMD_STREAM, 2 + 5 + 3);
  jtag_frame(tx_bytes, rx_bytes);
  if (rx_bytes[2][3] !== 1'b1) fail("streamed record without VALID");
  frame_of(CMD_STREAM, 2 + 5 + 1);
  jtag_frame_ex(tx_bytes, 5, 0, -1, rx_bytes);
  frame_of(CMD_STREAM, 2 + 5 * 5);
  jtag_frame(tx_bytes, rx_bytes);
  for (int i = 0; i < 5; i++)
    if (rx_bytes[2+5*3+i] !== 8'h00) fail("record after the last one is not all zero");
  read_status();
  if (!status[3][FLAG_FRAMING]) fail("mid-byte end of a STREAM frame did not set FRAMING");

  // Time load and read.
  tx_bytes = '{CMD_LOAD_TIME, 8'h12, 8'h34, 8'h56, 8'h78, 8'hFF, 8'hF0};
  jtag_frame(tx_bytes, rx_bytes);
  frame_of(CMD_READ_TIME, 8);
  jtag_frame(tx_bytes, rx_bytes);
  if ({rx_bytes[2], rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== 32'h1234_5678
        || {rx_bytes[6], rx_bytes[7]} < 16'hFFF0)
    fail("READ_TIME after LOAD_TIME");

  // First instruction a SEL to a channel: the OE falls one edge later.
  program_words = '{24'h400001, 24'h10000A, W_HALT};
  load_program(program_words);
  run_and_measure(1, edges);
  $display("MEASURE jtag_run_sel_ch edges=%0d", edges);
  if (edges != RUN_SEL_CH_EDGES || edges > RUN_TARGET_EDGES)
    fail($sformatf(
         "RUN to SEL over JTAG: %0d edges, the JTAG page gives %0d", edges, RUN_SEL_CH_EDGES));
  wait_not_running();
endtask

task automatic scn_jtag_busy_abort();
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;
  jtag_ir(INSTR_CMD);
  // BUSY: a program write and a RUN while running; the test reset does not
  // stop the sequencer.
  program_words = '{24'h104E20, W_HALT};
  load_program(program_words);
  command(CMD_CLEAR_FLAGS);
  command(CMD_RUN);
  write_word(6'd1, W_SAMPLE);
  command(CMD_RUN);
  jtag_trst_step();
  if (!running) fail("the test reset stopped the sequencer");
  jtag_ir(INSTR_CMD);
  read_status();
  if (!status[3][FLAG_BUSY]) fail("write while running did not set BUSY");
  command(CMD_ABORT);
  wait_cycles(4);
  if (running) fail("ABORT did not stop the program");
  check_word(6'd1, W_HALT);

  // ABORT in the middle of a DAC frame: DACW in a loop of 1000.
  program_words = '{24'hC203E8, 24'h60ABCD, W_ENDLOOP, W_HALT};
  load_program(program_words);
  cut_mid_frame = 1'b0;
  for (attempt = 0; attempt < 6 && !cut_mid_frame; attempt++) begin
    command(CMD_RUN);
    wait_cycles(40 + $urandom_range(36));
    fork
      command(CMD_ABORT);
      begin
        logic sync_before;
        while (running) begin
          sync_before = dac_sync_n;
          @(negedge clk);
        end
        edges = cycle;
        cut_mid_frame = !sync_before;
      end
    join
    edges = edges - u_drv.seq_rise_cycle[u_drv.shift_index[7]];
    $display("MEASURE jtag_abort edges=%0d", edges);
    if (edges != ABORT_EDGES)
      fail($sformatf("ABORT over JTAG: %0d edges, the JTAG page gives %0d", edges, ABORT_EDGES));
    if (dac_sync_n !== 1'b1 || dac_sck !== 1'b0 || dac_sdo !== 1'b0)
      fail("DAC pins not safe after ABORT");
    read_status();
    if (status[0] !== 8'd4) fail("state not ABORTED");
  end
  if (!cut_mid_frame) fail("no ABORT landed inside a DAC frame");

  // Flags, FIFO clear, NOP, an unknown command; the STATUS instruction.
  command(CMD_NOP);
  command(CMD_UNKNOWN);
  read_status();
  if (!status[3][FLAG_BAD_CMD]) fail("unknown command did not set BAD_CMD");
  command(CMD_CLEAR_FIFO);
  command(CMD_CLEAR_FLAGS);
  read_status();
  if (status[3] !== 8'h00) fail("CLEAR_FLAGS left a flag");
  jtag_ir(INSTR_STATUS);
  begin
    logic bits[$];
    logic out [$];
    repeat (8) bits.push_back(1'($urandom));
    jtag_dr(bits, 1'b0, out);
    if (byte_of(out, 0) !== status_seen || status_seen !== summary)
      fail("STATUS register is not the status summary");
  end
  jtag_ir(INSTR_CMD);

  // TAP reset in a frame and Exit1-DR mid-byte: WRITE_WORD discarded,
  // FRAMING set.
  write_word(6'd5, 24'h123456);
  tx_bytes = '{CMD_WRITE_WORD, 8'd5, 8'hAA, 8'hBB, 8'hCC};
  jtag_frame_ex(tx_bytes, 0, 0, 8 * 3 + 4, rx_bytes);
  jtag_ir(INSTR_CMD);
  read_status();
  if (!status[3][FLAG_FRAMING]) fail("test reset in a frame did not set FRAMING");
  check_word(6'd5, 24'h123456);
  command(CMD_CLEAR_FLAGS);
  tx_bytes = '{CMD_WRITE_WORD, 8'd5, 8'hAA, 8'hBB};
  jtag_frame_ex(tx_bytes, 3, 0, -1, rx_bytes);
  read_status();
  if (!status[3][FLAG_FRAMING]) fail("Exit1-DR mid-byte did not set FRAMING");
  check_word(6'd5, 24'h123456);
  command(CMD_CLEAR_FLAGS);
  // A frame with no complete byte is ignored: no FRAMING.
  tx_bytes.delete();
  jtag_frame(tx_bytes, rx_bytes);
  read_status();
  if (status[3][FLAG_FRAMING]) fail("a frame with no byte set FRAMING");
endtask

task automatic scn_jtag_stream_rate();
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;
  jtag_ir(INSTR_CMD);
  // Streaming rate at the fastest TCK (clk/8): eight records, 40 TCK
  // periods a record.
  program_words = '{24'h400000, 24'hC20008, W_SAMPLE, W_ENDLOOP, W_HALT};
  load_program(program_words);
  command(CMD_RUN);
  wait_cycles(8);
  wait_not_running();
  u_drv.mode = 0;
  pause_per_mille = 0;
  frame_of(CMD_STREAM, 2 + 5 * 6);
  jtag_frame(tx_bytes, rx_bytes);
  pause_per_mille = 25;
  u_drv.mode = 1;
  for (int i = 0; i < 6; i++) if (rx_bytes[2+5*i][3] !== 1'b1) fail("streamed record not VALID");
  edges = (jtag_load_cycles[2+5*5] - jtag_load_cycles[2]) / 5;
  $display("MEASURE jtag_stream cycles_per_record=%0d records_per_s=%0d", edges, 49152000 / edges);
  if (edges != 320)
    fail($sformatf("streaming: %0d cycles a record, the JTAG page gives 320", edges));
  // CLEAR_FIFO drops the two records left.
  if (!cap_avail) fail("no record left after the rate stream");
  command(CMD_CLEAR_FIFO);
  wait_cycles(2);
  if (cap_avail) fail("CLEAR_FIFO left records");
  read_status();
  if (status[4] !== 8'd0) fail("FIFO level not 0 after CLEAR_FIFO");
endtask

task automatic scn_jtag_collisions();
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;
  jtag_ir(INSTR_CMD);
  // ---------------------------------------------- collisions
  program_words = '{24'h100010, W_HALT};
  load_program(program_words);
  // JTAG first: the SPI frame (a RUN) is refused, its bytes are 0xFF.
  run_forbidden = 1'b1;
  fork
    begin
      frame_of(CMD_READ_STATUS, 12);
      jtag_frame(tx_bytes, jtag_rx);
    end
    begin
      while (!j_in_frame) @(negedge clk);
      wait_cycles(20 + $urandom_range(60));
      tx_bytes = '{CMD_RUN};
      spi_frame(tx_bytes, 0, 0, spi_rx);
      if (spi_rx[0] !== REFUSAL) fail("refused SPI frame did not read 0xFF");
    end
  join
  run_forbidden = 1'b0;
  if (jtag_rx[1] === REFUSAL) fail("the owning JTAG frame read the refusal pattern");
  read_status();
  if (!status[3][FLAG_COLLISION] || !summary[0]) fail("COLLISION not set (SPI refused)");
  command(CMD_CLEAR_FLAGS);

  // SPI first: the JTAG frame (a RUN) is refused, TDO all ones; STATUS
  // reads 0xFF while SPI owns the port.
  run_forbidden = 1'b1;
  fork
    begin
      frame_of(CMD_READ_STATUS, 40);
      spi_frame(tx_bytes, 0, 0, spi_rx);
    end
    begin
      wait_cycles(10 + $urandom_range(30));
      command(CMD_RUN);
      if (rx_bytes[0] !== REFUSAL) fail("refused JTAG frame did not read 0xFF");
      jtag_ir(INSTR_STATUS);
      begin
        logic bits[$];
        logic out [$];
        repeat (8) bits.push_back(1'b0);
        jtag_dr(bits, 1'b0, out);
        if (status_seen_owner != OWNER_SPI) fail("STATUS capture missed the SPI frame");
        if (byte_of(out, 0) !== REFUSAL) fail("STATUS did not read 0xFF while SPI owned the port");
      end
      jtag_ir(INSTR_CMD);
      // A refused frame that ends mid-byte sets no FRAMING.
      tx_bytes = '{CMD_WRITE_WORD};
      jtag_frame_ex(tx_bytes, 3, 0, -1, rx_bytes);
      if (jtag_start_owner != OWNER_SPI) fail("mid-byte JTAG frame missed the SPI frame");
    end
  join
  run_forbidden = 1'b0;
  if (spi_rx[1] === REFUSAL) fail("the owning SPI frame read the refusal pattern");
  tx_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
  spi_frame(tx_bytes, 0, 0, spi_rx);
  if (!spi_rx[5][FLAG_COLLISION]) fail("COLLISION not set (JTAG refused), read over SPI");
  if (spi_rx[5][FLAG_FRAMING]) fail("a refused frame's framing error set FRAMING");
  tx_bytes = '{CMD_CLEAR_FLAGS};
  spi_frame(tx_bytes, 0, 0, spi_rx);

  // Both start in the same cycle: SPI wins; its summary byte 0 does not
  // show the collision yet, byte 1 does.
  for (int tie = 0; tie < 4; tie++) begin
    align_at = u_spi.cycle + 400;
    run_forbidden = 1'b1;
    fork
      begin
        tx_bytes = '{CMD_RUN, 8'h00};
        jtag_frame_ex(tx_bytes, 0, align_at, -1, jtag_rx);
      end
      begin
        tx_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
        spi_frame(tx_bytes, align_at, 0, spi_rx);
      end
    join
    run_forbidden = 1'b0;
    if (jtag_rx[0] !== REFUSAL || jtag_rx[1] !== REFUSAL) fail("tie: JTAG not refused");
    if (spi_rx[0][0] !== 1'b0 || spi_rx[1][0] !== 1'b1 || !spi_rx[5][FLAG_COLLISION])
      fail("tie: summary bytes 0 and 1 or status byte 3");
    tx_bytes = '{CMD_CLEAR_FLAGS};
    spi_frame(tx_bytes, 0, 0, spi_rx);
  end
  if (ties != 4) fail($sformatf("%0d of 4 ties reached the command port", ties));

  // SPI's frame ends in the cycle JTAG's starts: refused. Then, while the
  // refused JTAG frame goes on, a new SPI frame is granted (READ_ID).
  align_at = u_spi.cycle + 600;
  run_forbidden = 1'b1;
  fork
    begin
      tx_bytes = '{CMD_RUN, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      jtag_frame_ex(tx_bytes, 0, align_at, -1, jtag_rx);
    end
    begin
      tx_bytes = '{CMD_NOP, 8'h00};
      spi_frame(tx_bytes, 0, align_at, spi_rx);
      tx_bytes = '{CMD_READ_ID, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
      spi_frame(tx_bytes, 0, 0, spi_rx);
      if ({spi_rx[2], spi_rx[3], spi_rx[4], spi_rx[5]} !== 32'h4553_0100)
        fail("SPI frame granted during a refused JTAG frame: READ_ID bytes");
      if (!j_in_frame) fail("the refused JTAG frame ended before the new SPI frame");
    end
  join
  run_forbidden = 1'b0;
  foreach (jtag_rx[n]) if (jtag_rx[n] !== REFUSAL) fail("end-and-start: JTAG not refused");
  if (end_and_start != 1 || regrants == 0)
    fail($sformatf("end-and-start %0d, regrants %0d", end_and_start, regrants));

  // No deadlock: both transports still work, and a RUN over SPI then an
  // ABORT over JTAG act.
  read_status();
  if (!status[3][FLAG_COLLISION]) fail("COLLISION not set (end and start)");
  tx_bytes = '{CMD_RUN};
  spi_frame(tx_bytes, 0, 0, spi_rx);
  wait_cycles(8);
  if (!running) fail("RUN over SPI after the collisions");
  command(CMD_ABORT);
  wait_cycles(4);
  if (running) fail("ABORT over JTAG after the collisions");
  wait_cycles(50);
endtask

task automatic scn_jtag_random();
  logic [23:0] program_words[$];
  int unsigned edges;
  logic [31:0] idcode_seen;
  logic [7:0] spi_rx[$];
  logic [7:0] jtag_rx[$];
  logic cut_mid_frame;
  int unsigned attempt;
  int unsigned align_at;
  jtag_ir(INSTR_CMD);
  // Random host frames over JTAG, now and then with an SPI frame at a
  // random offset (collisions either way), cut short at a byte boundary
  // or mid-byte, or by TRST_N; every pin, TDO and MISO byte compared.
  program_words = '{
      24'h400002,
      24'hC40014,
      W_SAMPLE,
      24'h600F0F,
      24'h10001E,
      W_ENDLOOP,
      W_TSTAMP,
      W_HALT
  };
  load_program(program_words);
  for (int frame = 0; frame < RANDOM_FRAMES; frame++) begin
    logic [7:0] code;
    int unsigned length;
    int unsigned extra;
    int trst_bit;
    u_drv.mode = frame % 11 == 0 ? 2 : frame % 3 == 0 ? 0 : 1;
    case ($urandom_range(
        11
    ))
      0: begin
        code   = CMD_RUN;
        length = 1;
      end
      1: begin
        code   = CMD_ABORT;
        length = 1;
      end
      2: begin
        code   = CMD_WRITE_WORD;
        length = 5;
      end
      3: begin
        code   = CMD_READ_WORD;
        length = 6;
      end
      4: begin
        code   = CMD_READ_STATUS;
        length = 12;
      end
      5: begin
        code   = CMD_READ_TIME;
        length = 8;
      end
      6: begin
        code   = CMD_STREAM;
        length = 2 + 5 * $urandom_range(3);
      end
      7: begin
        code   = CMD_LOAD_TIME;
        length = 7;
      end
      8: begin
        code   = CMD_CLEAR_FLAGS;
        length = 1;
      end
      9: begin
        code   = 8'($urandom_range(1)) ? CMD_CLEAR_FIFO : CMD_NOP;
        length = 2;
      end
      10: begin
        code   = CMD_READ_ID;
        length = 6;
      end
      default: begin
        code   = 8'($urandom);
        length = 3;
      end
    endcase
    frame_of(code, length);
    // Program writes stay clear of the program; some go past the end.
    if (code == CMD_WRITE_WORD) tx_bytes[1] = 8'($urandom_range(8, 70));
    if (code == CMD_READ_WORD) tx_bytes[1] = 8'($urandom_range(70));
    // A third of the frames are cut short.
    if ($urandom_range(2) == 0)
      while (tx_bytes.size() > $urandom_range(length)) void'(tx_bytes.pop_back());
    extra = $urandom_range(4) == 0 ? $urandom_range(7, 1) : 0;
    trst_bit = ($urandom_range(14) == 0 && tx_bytes.size() > 0) ?
        int'($urandom_range(8 * tx_bytes.size() - 1)) : -1;
    if ($urandom_range(3) == 0) begin
      fork
        jtag_frame_ex(tx_bytes, extra, 0, trst_bit, jtag_rx);
        begin
          logic [7:0] spi_bytes[$];
          wait_cycles($urandom_range(400));
          spi_bytes = '{CMD_READ_STATUS, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
          while (spi_bytes.size() > $urandom_range(6, 1)) void'(spi_bytes.pop_back());
          spi_frame(spi_bytes, 0, 0, spi_rx);
        end
      join
    end else begin
      jtag_frame_ex(tx_bytes, extra, 0, trst_bit, jtag_rx);
    end
    if (trst_bit >= 0) jtag_ir(INSTR_CMD);
  end
  u_drv.mode = 1;
  command(CMD_ABORT);
  wait_cycles(20);
endtask

task automatic run_jtag(input string name, input bit listing, inout bit found);
  static
  string
  names[] = '{
      "jtag_basic",
      "jtag_busy_abort",
      "jtag_stream_rate",
      "jtag_collisions",
      "jtag_random"
  };
  if (listing) begin
    foreach (names[i]) $display("SCENARIO %s", names[i]);
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "jtag_basic": scn_jtag_basic();
    "jtag_busy_abort": scn_jtag_busy_abort();
    "jtag_stream_rate": scn_jtag_stream_rate();
    "jtag_collisions": scn_jtag_collisions();
    "jtag_random": scn_jtag_random();
    default: found = 1'b0;
  endcase
  if (found)
    $display(
        "tb_sys:%s: %0d ties, %0d SPI and %0d JTAG refusals, %0d regrants, %0d runs, %0d TCK rises",
        name,
        ties,
        spi_refusals,
        jtag_refusals,
        regrants,
        run_starts,
        u_drv.rises
    );
endtask
