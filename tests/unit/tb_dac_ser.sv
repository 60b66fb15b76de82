// Unit bench for elver_dac_ser: SYNC, SCK, SDO and busy are compared each
// cycle with the DACW waveform of the elver-seq specification ("Instruction
// timing", "DAC serializer"); a behavioral mode-1 DAC recovers each word.
module tb_dac_ser_env
  import elver_pkg::*;
#(
    parameter int unsigned DIV = 2,
    parameter int unsigned LEN = 16,
    parameter int unsigned SEED = 1,
    parameter int unsigned RUN_CYCLES = 150000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned HALF = DIV / 2;
  // Edges after the issue edge at which SYNC rises, and DACW's length.
  localparam int unsigned SYNC_RISE = (2 * LEN + 1) * HALF;
  localparam int unsigned DACW_CYCLES = (LEN + 2) * DIV;

  elver_dac_if dac_bus ();
  logic rst_n;
  logic sdo;
  logic sck;
  logic sync_n;

  elver_dac_ser #(
      .DAC_FRAME_LEN_P(LEN),
      .DAC_DIV_P      (DIV)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dac        (dac_bus.ser),
      .dac_sdo_o  (sdo),
      .dac_sck_o  (sck),
      .dac_sync_no(sync_n)
  );

  // ------------------------------------------------------------ reference
  // ref_edge counts edges since the issue edge of the frame in progress.
  logic ref_framing;
  int unsigned ref_edge;
  logic [LEN-1:0] ref_word;
  logic ref_sync_n;
  logic ref_sck;
  logic ref_sdo;
  // Frames as the DAC must see them: the word, and whether all its SCK
  // falling edges came before SYNC rose.
  typedef enum logic [1:0] {
    FRAME_CUT,
    FRAME_COMPLETE,
    // Stopped on the edge of the last SCK fall: SYNC rises together with
    // it, and a real DAC may or may not take the last bit.
    FRAME_EITHER
  } frame_end_e;
  logic [LEN-1:0] expected_words[$];
  frame_end_e expected_ends[$];

  function automatic logic wave_sck(int unsigned edge_index);
    if (edge_index < HALF || edge_index >= SYNC_RISE) return 1'b0;
    return ((edge_index - HALF) / HALF) % 2 == 0;
  endfunction

  function automatic logic wave_sdo(int unsigned edge_index, logic [LEN-1:0] word);
    int unsigned bit_index;
    if (edge_index >= SYNC_RISE) return 1'b0;
    // Bit 0 from the issue edge, bit i from SCK's i-th rising edge.
    bit_index = edge_index < HALF ? 0 : (edge_index - HALF) / (2 * HALF);
    return word[LEN-1-bit_index];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || dac_bus.safe) begin
      if (ref_framing && dac_armed) begin
        // A stop after the last SCK fall still leaves a complete word.
        expected_words.push_back(ref_word);
        if (ref_edge + 1 > 2 * LEN * HALF) expected_ends.push_back(FRAME_COMPLETE);
        else if (ref_edge + 1 == 2 * LEN * HALF) expected_ends.push_back(FRAME_EITHER);
        else expected_ends.push_back(FRAME_CUT);
      end
      ref_framing <= 1'b0;
      ref_sync_n <= 1'b1;
      ref_sck <= 1'b0;
      ref_sdo <= 1'b0;
    end else if (dac_bus.start) begin
      ref_framing <= 1'b1;
      ref_edge <= 0;
      ref_word <= dac_bus.data[LEN-1:0];
      ref_sync_n <= 1'b0;
      ref_sck <= 1'b0;
      ref_sdo <= dac_bus.data[LEN-1];
    end else if (ref_framing) begin
      ref_edge <= ref_edge + 1;
      ref_sck  <= wave_sck(ref_edge + 1);
      ref_sdo  <= wave_sdo(ref_edge + 1, ref_word);
      if (ref_edge + 1 == SYNC_RISE) begin
        ref_framing <= 1'b0;
        ref_sync_n  <= 1'b1;
        expected_words.push_back(ref_word);
        expected_ends.push_back(FRAME_COMPLETE);
      end
    end
  end

  // --------------------------------------------- behavioral mode-1 DAC
  // CPOL 0, CPHA 1: SDO is taken on SCK's falling edge while SYNC is low;
  // a frame is delivered on SYNC's rise.
  logic dac_armed;
  int unsigned dac_bits;
  logic [31:0] dac_shift;
  logic [31:0] received_words[$];
  int unsigned received_bits[$];

  always @(negedge sync_n) begin
    dac_bits  = 0;
    dac_shift = 0;
  end

  always @(negedge sck) begin
    if (dac_armed && !sync_n) begin
      dac_shift = {dac_shift[30:0], sdo};
      dac_bits++;
    end
  end

  always @(posedge sync_n) begin
    if (dac_armed) begin
      received_words.push_back(dac_shift);
      received_bits.push_back(dac_bits);
    end
  end

  // -------------------------------------------------------------- checks
  int unsigned cycle;
  int unsigned frames_complete;
  int unsigned frames_cut;
  int unsigned back_to_back;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  task automatic fail(input string what);
    $display("FAIL tb_dac_ser: cycle %0d (DAC_DIV %0d, DAC_FRAME_LEN %0d) %s", cycle, DIV, LEN,
             what);
    $fatal(1, "tb_dac_ser mismatch");
  endtask

  task automatic check(input string signal_name, input logic got, input logic expected);
    if (got !== expected)
      fail($sformatf(
           "%s expected %0b got %0b (frame edge %0d)", signal_name, expected, got, ref_edge));
  endtask

  task automatic check_outputs();
    check("dac_sync_no", sync_n, ref_sync_n);
    check("dac_sck_o", sck, ref_sck);
    check("dac_sdo_o", sdo, ref_sdo);
    check("busy", dac_bus.busy, !ref_sync_n);
    while (expected_words.size() > 0 && received_words.size() > 0) begin
      logic [LEN-1:0] word = expected_words.pop_front();
      frame_end_e frame_end = expected_ends.pop_front();
      logic [31:0] got_word = received_words.pop_front();
      int unsigned got_bits = received_bits.pop_front();
      if (frame_end == FRAME_EITHER) begin
        frames_cut++;
      end else if (frame_end == FRAME_COMPLETE) begin
        if (got_bits != LEN || got_word[LEN-1:0] !== word)
          fail($sformatf(
               "DAC received %0d bits 0x%0h, expected %0d bits 0x%0h", got_bits, got_word, LEN, word
               ));
        frames_complete++;
      end else begin
        if (got_bits >= LEN)
          fail($sformatf("DAC took a frame cut by a stop as complete (%0d bits)", got_bits));
        frames_cut++;
      end
    end
  endtask

  // ------------------------------------------------- exec-like stimulus
  int unsigned next_issue;
  int unsigned frame_issue;
  int unsigned abort_at;
  int unsigned idle_left;
  logic running;

  task automatic stop_now();
    dac_bus.safe = 1'b1;
    running = 1'b0;
    // RUN is refused in the cycle after a stop edge, so the next DACW
    // request comes two cycles after the stop request at the earliest.
    idle_left = 1 + $urandom % 5;
  endtask

  task automatic issue_next();
    int unsigned choice = $urandom % 16;
    if (choice < 11) begin
      dac_bus.start = 1'b1;
      dac_bus.data = '0;
      dac_bus.data[LEN-1:0] = LEN'($urandom);
      if (frame_issue + DACW_CYCLES == next_issue) back_to_back++;
      frame_issue = next_issue;
      // Stops at every point of the frame and of the gap after it.
      if ($urandom % 5 == 0) abort_at = next_issue + $urandom % DACW_CYCLES;
      next_issue = next_issue + DACW_CYCLES;
    end else if (choice == 11) begin
      stop_now();
    end else begin
      next_issue = next_issue + 1 + $urandom % 3;
    end
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    rst_n = 1'b0;
    dac_armed = 1'b0;
    dac_bus.start = 1'b0;
    dac_bus.data = '0;
    dac_bus.safe = 1'b0;
    running = 1'b0;
    idle_left = 3;
    abort_at = 0;
    frame_issue = 0;
    frames_complete = 0;
    frames_cut = 0;
    back_to_back = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    dac_armed = 1'b1;
    while (cycle < RUN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      dac_bus.start = 1'b0;
      // The data bus carries garbage outside a start cycle.
      dac_bus.data = DAC_FRAME_MAX'($urandom);
      dac_bus.safe = 1'b0;
      rst_n = 1'b1;
      if ($urandom % 30000 == 0) begin
        rst_n = 1'b0;
        running = 1'b0;
        idle_left = 2;
      end else if (running) begin
        if (abort_at == cycle || $urandom % 2000 == 0) stop_now();
        else if (cycle + 1 == next_issue) issue_next();
      end else begin
        idle_left--;
        if (idle_left == 0) begin
          running = 1'b1;
          next_issue = cycle + 2;
        end
      end
    end
    // Let the last frame finish so that the DAC delivers it.
    dac_bus.start = 1'b0;
    dac_bus.safe  = 1'b0;
    repeat (DACW_CYCLES + 2) begin
      @(negedge clk);
      check_outputs();
    end
    if (expected_words.size() != 0 || received_words.size() != 0)
      fail($sformatf(
           "%0d frames expected and %0d received left unmatched",
           expected_words.size(),
           received_words.size()
           ));
    $display(
        "tb_dac_ser DAC_DIV %0d DAC_FRAME_LEN %0d: %0d words recovered, %0d frames cut, %0d back to back",
        DIV, LEN, frames_complete, frames_cut, back_to_back);
    if (frames_complete == 0 || frames_cut == 0 || back_to_back == 0)
      fail("a required case was never exercised");
    done = 1'b1;
  end

endmodule

module tb_dac_ser;
  logic clk;
  logic done_default;
  logic done_wide;

  tb_unit_shell #(
      .NAME("tb_dac_ser"),
      .WATCHDOG_CYCLES(400000)
  ) u_shell (
      .clk(clk),
      .done_a(done_default),
      .done_b(done_wide)
  );

  tb_dac_ser_env #(
      .DIV (2),
      .LEN (16),
      .SEED(21)
  ) env_default (
      .clk (clk),
      .done(done_default)
  );

  tb_dac_ser_env #(
      .DIV (4),
      .LEN (20),
      .SEED(22)
  ) env_wide (
      .clk (clk),
      .done(done_wide)
  );

endmodule
