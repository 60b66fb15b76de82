// Unit bench for elver_spi_slave: an asynchronous SPI mode-0 host and a stub
// host controller; the command port and MISO are compared each cycle with a
// reference written from the elver-seq specification, "Host command port".
module tb_spi_slave;
  localparam longint CLK_HALF_PS = 10173;
  localparam longint CLK_PS = 2 * CLK_HALF_PS;
  // Host edges keep this far from a rising clock edge, so that the
  // synchronizers see each pin change on a predictable edge.
  localparam longint EDGE_MARGIN_PS = 1500;
  localparam int unsigned FRAMES = 600;
  localparam int unsigned SEED = 41;
  localparam int unsigned WATCHDOG_CYCLES = 1000000;

  logic clk;
  logic rst_n;
  logic spi_sck;
  logic spi_cs_n;
  logic spi_mosi;
  logic spi_miso;
  logic spi_miso_oe;

  elver_cmd_if cmd_bus ();

  elver_spi_slave dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .spi_sck_i    (spi_sck),
      .spi_cs_ni    (spi_cs_n),
      .spi_mosi_i   (spi_mosi),
      .spi_miso_o   (spi_miso),
      .spi_miso_oe_o(spi_miso_oe),
      .cmd          (cmd_bus.front)
  );

  initial clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  int unsigned cycle;
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  task automatic fail(input string what);
    $display("FAIL tb_spi_slave: cycle %0d %s", cycle, what);
    $fatal(1, "tb_spi_slave mismatch");
  endtask

  // ------------------------------------------------------------ reference
  // Two-flop synchronizers of the same depth and the edge-detect flop, with
  // the reset values of the specification: SCK 0, CS_n 1, MOSI 0.
  logic ref_sck_meta;
  logic ref_sck_sync;
  logic ref_sck_prev;
  logic ref_cs_meta;
  logic ref_cs_sync;
  logic ref_cs_prev;
  logic ref_mosi_meta;
  logic ref_mosi_sync;
  logic [2:0] ref_bit_count;
  logic [7:0] ref_rx_shift;
  logic ref_rx_valid;
  logic [7:0] ref_rx_byte;
  logic [7:0] ref_tx_shift;
  logic ref_miso;
  logic ref_miso_oe;

  logic ref_sck_rise;
  logic ref_cs_fall;
  logic ref_cs_rise;
  logic ref_bit;
  logic ref_byte_done;
  logic ref_tx_load;
  logic ref_frame_end;
  logic ref_frame_error;

  always_comb begin
    ref_sck_rise = ref_sck_sync && !ref_sck_prev;
    ref_cs_fall = !ref_cs_sync && ref_cs_prev;
    ref_cs_rise = ref_cs_sync && !ref_cs_prev;
    // A rise in the cycle of the CS_n fall breaks CS setup and is no bit.
    ref_bit = ref_sck_rise && !ref_cs_sync && !ref_cs_fall;
    ref_byte_done = ref_bit && ref_bit_count == 3'd7;
    ref_tx_load = ref_cs_fall || ref_byte_done;
    ref_frame_end = ref_cs_rise && ref_bit_count == 3'd0;
    ref_frame_error = ref_cs_rise && ref_bit_count != 3'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_sck_meta <= 1'b0;
      ref_sck_sync <= 1'b0;
      ref_sck_prev <= 1'b0;
      ref_cs_meta <= 1'b1;
      ref_cs_sync <= 1'b1;
      ref_cs_prev <= 1'b1;
      ref_mosi_meta <= 1'b0;
      ref_mosi_sync <= 1'b0;
      ref_bit_count <= 3'd0;
      ref_rx_valid <= 1'b0;
      ref_miso <= 1'b0;
      ref_miso_oe <= 1'b0;
    end else begin
      ref_sck_meta  <= spi_sck;
      ref_sck_sync  <= ref_sck_meta;
      ref_sck_prev  <= ref_sck_sync;
      ref_cs_meta   <= spi_cs_n;
      ref_cs_sync   <= ref_cs_meta;
      ref_cs_prev   <= ref_cs_sync;
      ref_mosi_meta <= spi_mosi;
      ref_mosi_sync <= ref_mosi_meta;
      ref_rx_valid  <= ref_byte_done;
      if (ref_byte_done) ref_rx_byte <= {ref_rx_shift[6:0], ref_mosi_sync};
      if (ref_cs_fall) begin
        ref_bit_count <= 3'd0;
      end else if (ref_bit) begin
        ref_bit_count <= ref_bit_count + 3'd1;
        ref_rx_shift  <= {ref_rx_shift[6:0], ref_mosi_sync};
      end
      // MISO advances on the edge after a detected rise; a byte's MSB goes
      // out on the edge after its tx_load.
      if (ref_cs_rise) begin
        ref_miso <= 1'b0;
        ref_miso_oe <= 1'b0;
      end else if (ref_tx_load) begin
        ref_tx_shift <= cmd_bus.tx_byte;
        ref_miso <= cmd_bus.tx_byte[7];
        ref_miso_oe <= 1'b1;
      end else if (ref_bit) begin
        ref_miso <= ref_tx_shift[3'd6-ref_bit_count];
      end
    end
  end

  // ------------------------------------- per-cycle checks and stub host
  // Bytes the stub offered at each tx_load and the bytes received, of the
  // frame in progress or last ended.
  logic [7:0] frame_tx[$];
  logic [7:0] frame_rx[$];
  int unsigned frames_ended;
  int unsigned frames_errored;
  logic checking;
  // MISO is a flop output: a change seen at a falling clock edge happened
  // on the rising edge before it.
  logic last_miso;
  longint miso_changed_at;

  task automatic check(input string signal_name, input logic [7:0] got, input logic [7:0] expected);
    if (got !== expected)
      fail($sformatf("%s expected 0x%0h got 0x%0h", signal_name, expected, got));
  endtask

  initial begin
    checking = 1'b0;
    frames_ended = 0;
    frames_errored = 0;
    cmd_bus.tx_byte = 8'h00;
    miso_changed_at = 0;
    forever begin
      @(negedge clk);
      if (spi_miso !== last_miso) miso_changed_at = $time - CLK_HALF_PS;
      last_miso = spi_miso;
      if (checking) begin
        check("frame_start", 8'(cmd_bus.frame_start), 8'(ref_cs_fall));
        check("tx_load", 8'(cmd_bus.tx_load), 8'(ref_tx_load));
        check("rx_valid", 8'(cmd_bus.rx_valid), 8'(ref_rx_valid));
        if (ref_rx_valid) check("rx_byte", cmd_bus.rx_byte, ref_rx_byte);
        check("frame_end", 8'(cmd_bus.frame_end), 8'(ref_frame_end));
        check("frame_error", 8'(cmd_bus.frame_error), 8'(ref_frame_error));
        check("spi_miso_o", 8'(spi_miso), 8'(ref_miso));
        check("spi_miso_oe_o", 8'(spi_miso_oe), 8'(ref_miso_oe));
        if (ref_cs_fall) begin
          frame_tx.delete();
          frame_rx.delete();
        end
        if (ref_rx_valid) frame_rx.push_back(ref_rx_byte);
        if (ref_frame_end) frames_ended++;
        if (ref_frame_error) frames_errored++;
      end
      // A new byte to send in every cycle: only the one of a tx_load cycle
      // may reach MISO.
      cmd_bus.tx_byte = 8'($urandom);
      if (checking && ref_tx_load) frame_tx.push_back(cmd_bus.tx_byte);
    end
  end

  // ------------------------------------------------------ SPI host

  function automatic longint off_grid(longint at);
    longint phase = (at - CLK_HALF_PS) % CLK_PS;
    if (phase < EDGE_MARGIN_PS) return at + EDGE_MARGIN_PS - phase;
    if (phase > CLK_PS - EDGE_MARGIN_PS) return at + (CLK_PS - phase) + EDGE_MARGIN_PS;
    return at;
  endfunction

  task automatic go_to(longint at);
    if (at > $time) #(at - $time);
  endtask

  // Extra time on top of a minimum: none at full speed, some jitter, or slow.
  function automatic longint slack(int unsigned profile);
    case (profile)
      0: return 0;
      1: return longint'($urandom % (3 * CLK_PS));
      default: return longint'(4 * CLK_PS + $urandom % (8 * CLK_PS));
    endcase
  endfunction

  int unsigned frame_index;
  int unsigned bits_checked;
  int unsigned min_miso_margin_ps;

  task automatic host_frame(int unsigned byte_count, int unsigned cut_bits, int unsigned profile);
    int unsigned total_bits = 8 * byte_count + cut_bits;
    logic [7:0] mosi_bytes[$];
    logic seen_bits[$];
    longint cs_fall_at;
    longint rise_at;
    longint fall_at;
    longint low_time;
    int unsigned frames_closed_before = frames_ended + frames_errored;
    for (int i = 0; i <= byte_count; i++) mosi_bytes.push_back(8'($urandom));
    // CS_n falls at a random phase of the core clock.
    cs_fall_at = off_grid($time + longint'($urandom % CLK_PS));
    go_to(cs_fall_at);
    spi_cs_n = 1'b0;
    if (total_bits == 0) begin
      go_to(off_grid($time + 4 * CLK_PS + slack(profile)));
    end else begin
      go_to(off_grid(cs_fall_at + longint'($urandom % (2 * CLK_PS - 2 * EDGE_MARGIN_PS))));
      spi_mosi = mosi_bytes[0][7];
      rise_at  = off_grid(cs_fall_at + 4 * CLK_PS + slack(profile));
      for (int k = 0; k < total_bits; k++) begin
        go_to(rise_at);
        // The host samples MISO at its SCK rise.
        if (spi_miso_oe !== 1'b1) fail($sformatf("frame %0d bit %0d: MISO OE low", frame_index, k));
        if ($time - miso_changed_at < CLK_PS)
          fail($sformatf(
               "frame %0d bit %0d: MISO changed %0d ps before the SCK rise",
               frame_index,
               k,
               $time - miso_changed_at
               ));
        if ($time - miso_changed_at < min_miso_margin_ps)
          min_miso_margin_ps = int'($time - miso_changed_at);
        seen_bits.push_back(spi_miso);
        spi_sck = 1'b1;
        fall_at = off_grid(rise_at + 2 * CLK_PS + slack(profile));
        go_to(fall_at);
        spi_sck  = 1'b0;
        low_time = 2 * CLK_PS + slack(profile);
        if (k + 1 < total_bits) begin
          // MOSI changes after the fall, at least a cycle before the rise.
          go_to(off_grid(fall_at + longint'($urandom % (low_time - CLK_PS - 2 * EDGE_MARGIN_PS))));
          spi_mosi = mosi_bytes[(k+1)/8][7-(k+1)%8];
        end
        rise_at = off_grid(fall_at + low_time);
      end
      go_to(off_grid(fall_at + CLK_PS + slack(profile)));
    end
    spi_cs_n = 1'b1;
    spi_mosi = 1'($urandom);
    // CS_n high time; the slave reports the frame's end within it.
    go_to(off_grid($time + 4 * CLK_PS + slack(profile)));
    if (frames_ended + frames_errored != frames_closed_before + 1)
      fail($sformatf("frame %0d: no frame end or framing error reported", frame_index));
    if (frame_rx.size() != byte_count)
      fail($sformatf(
           "frame %0d: %0d bytes received, %0d sent", frame_index, frame_rx.size(), byte_count));
    for (int i = 0; i < byte_count; i++)
      if (frame_rx[i] !== mosi_bytes[i])
        fail($sformatf(
             "frame %0d byte %0d: received 0x%0h, host sent 0x%0h",
             frame_index,
             i,
             frame_rx[i],
             mosi_bytes[i]
             ));
    if (frame_tx.size() != byte_count + 1)
      fail($sformatf(
           "frame %0d: %0d tx loads, expected %0d", frame_index, frame_tx.size(), byte_count + 1));
    for (int k = 0; k < total_bits; k++) begin
      if (seen_bits[k] !== frame_tx[k/8][7-k%8])
        fail($sformatf(
             "frame %0d bit %0d: host saw MISO %0b, tx byte 0x%0h has %0b",
             frame_index,
             k,
             seen_bits[k],
             frame_tx[k/8],
             frame_tx[k/8][7-k%8]
             ));
      bits_checked++;
    end
  endtask

  // SCK activity while CS_n is high belongs to another slave: no effect.
  task automatic foreign_clocks();
    int unsigned toggles = 1 + $urandom % 12;
    go_to(off_grid($time + 5 * CLK_PS));
    for (int i = 0; i < toggles; i++) begin
      spi_mosi = 1'($urandom);
      go_to(off_grid($time + 2 * CLK_PS + slack(1)));
      spi_sck = 1'b1;
      go_to(off_grid($time + 2 * CLK_PS + slack(1)));
      spi_sck = 1'b0;
    end
    go_to(off_grid($time + 5 * CLK_PS));
  endtask

  initial begin
    int unsigned byte_count;
    int unsigned cut_bits;
    int unsigned errors_before;
    void'($urandom(SEED));
    rst_n = 1'b0;
    spi_sck = 1'b0;
    spi_cs_n = 1'b1;
    spi_mosi = 1'b0;
    bits_checked = 0;
    min_miso_margin_ps = 1 << 30;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (2) @(negedge clk);
    for (frame_index = 0; frame_index < FRAMES; frame_index++) begin
      byte_count = $urandom % 7;
      cut_bits = $urandom % 3 == 0 ? 1 + $urandom % 7 : 0;
      errors_before = frames_errored;
      host_frame(byte_count, cut_bits, frame_index < 100 ? 0 : $urandom % 3);
      if ((frames_errored != errors_before) != (cut_bits != 0))
        fail($sformatf(
             "frame %0d cut after %0d bits: framing error %0b",
             frame_index,
             8 * byte_count + cut_bits,
             frames_errored != errors_before
             ));
      if ($urandom % 4 == 0) foreign_clocks();
    end
    $display("tb_spi_slave: %0d frames, %0d ended at a byte boundary, %0d framing errors,", FRAMES,
             frames_ended, frames_errored);
    $display("  %0d MISO bits checked at the host, least MISO margin before a sample %0d ps",
             bits_checked, min_miso_margin_ps);
    $display("PASS tb_spi_slave");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL tb_spi_slave: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_spi_slave hung");
  end

endmodule
