// Unit bench for elver_jtag_top and the TAP alone: an asynchronous JTAG
// adapter, a host answering every tx_load, a memory BIST stand-in with a new
// result every cycle, and a cycle reference from the JTAG page; every output
// compared on every cycle and every scan checked at the adapter (IDCODE, IR
// capture, BYPASS, STATUS, MBIST, CMD bytes both ways).
module tb_jtag;
  import elver_jtag_tap_ref_pkg::*;
  localparam longint CLK_HALF_PS = 10173;
  localparam longint CLK_PS = 2 * CLK_HALF_PS;
  localparam int unsigned WATCHDOG_CYCLES = 8000000;
  localparam int unsigned SEED = 1149;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1455_3001;
  // A second instance with another IDCODE (bit 0 set, as the page requires).
  localparam logic [31:0] IDCODE_OTHER = 32'hA6C3_5E97;
  localparam int unsigned CMD_FRAMES = 1500;
  localparam int unsigned WALK_STEPS = 40000;

  // Instructions of the JTAG page (state codes: elver_jtag_tap_ref_pkg).
  localparam logic [3:0] INSTR_IDCODE = 4'h1;
  localparam logic [3:0] INSTR_CMD = 4'h2;
  localparam logic [3:0] INSTR_STATUS = 4'h3;
  localparam logic [3:0] INSTR_MBIST = 4'h4;
  // The MBIST start follows the TCK pin rise that enters Run-Test/Idle by
  // two synchronizer edges, the detection cycle and one flop (section 11).
  localparam int unsigned MBIST_START_AFTER_RISE = 3;

  logic clk;
  logic done;
  logic rst_n;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic [7:0] host_tx;

  tb_unit_shell #(
      .NAME("tb_jtag"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  // ------------------------------------------------------------ designs
  logic tdo_a;
  logic tdo_oe_a;
  logic frame_start_a;
  logic tx_load_a;
  logic rx_valid_a;
  logic [7:0] rx_byte_a;
  logic frame_end_a;
  logic frame_error_a;
  logic refused_a;
  logic tdo_b;
  logic tdo_oe_b;
  logic frame_start_b;
  logic tx_load_b;
  logic rx_valid_b;
  logic [7:0] rx_byte_b;
  logic frame_end_b;
  logic frame_error_b;
  logic refused_b;

  elver_jtag_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .jtag_tck_i       (tck),
      .jtag_tms_i       (tms),
      .jtag_tdi_i       (tdi),
      .jtag_trst_ni     (trst_n),
      .jtag_tdo_o       (tdo_a),
      .jtag_tdo_oe_o    (tdo_oe_a),
      .cmd_frame_start_o(frame_start_a),
      .cmd_tx_load_o    (tx_load_a),
      .cmd_tx_byte_i    (host_tx),
      .cmd_rx_valid_o   (rx_valid_a),
      .cmd_rx_byte_o    (rx_byte_a),
      .cmd_frame_end_o  (frame_end_a),
      .cmd_frame_error_o(frame_error_a),
      .cmd_refused_o    (refused_a)
  );

  elver_jtag_top #(
      .IDCODE_P(IDCODE_OTHER)
  ) u_dut_b (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .jtag_tck_i       (tck),
      .jtag_tms_i       (tms),
      .jtag_tdi_i       (tdi),
      .jtag_trst_ni     (trst_n),
      .jtag_tdo_o       (tdo_b),
      .jtag_tdo_oe_o    (tdo_oe_b),
      .cmd_frame_start_o(frame_start_b),
      .cmd_tx_load_o    (tx_load_b),
      .cmd_tx_byte_i    (host_tx),
      .cmd_rx_valid_o   (rx_valid_b),
      .cmd_rx_byte_o    (rx_byte_b),
      .cmd_frame_end_o  (frame_end_b),
      .cmd_frame_error_o(frame_error_b),
      .cmd_refused_o    (refused_b)
  );

  // The TAP alone, with the memory BIST result input driven by the bench
  // (elver_jtag_top ties it to 0).
  logic tdo_c;
  logic tdo_oe_c;
  logic bist_start_c;
  logic [31:0] bist_result_c;
  elver_cmd_if cmd_c ();
  assign cmd_c.tx_byte = host_tx;

  elver_jtag_tap u_dut_c (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .jtag_tck_i   (tck),
      .jtag_tms_i   (tms),
      .jtag_tdi_i   (tdi),
      .jtag_trst_ni (trst_n),
      .jtag_tdo_o   (tdo_c),
      .jtag_tdo_oe_o(tdo_oe_c),
      .bist_start_o (bist_start_c),
      .bist_result_i(bist_result_c),
      .cmd          (cmd_c.front)
  );

  // ------------------------------------------------------- references
  logic exp_tdo_a;
  logic exp_tdo_oe_a;
  logic exp_frame_start_a;
  logic exp_tx_load_a;
  logic exp_rx_valid_a;
  logic [7:0] exp_rx_byte_a;
  logic exp_frame_end_a;
  logic exp_frame_error_a;
  logic [3:0] ref_state;
  logic [3:0] ref_instr;
  logic ref_in_frame;
  logic [2:0] ref_bit_count;
  logic ref_rise;
  logic ref_fall;
  logic ref_test_reset;
  logic exp_tdo_b;
  logic exp_tdo_oe_b;
  logic exp_frame_start_b;
  logic exp_tx_load_b;
  logic exp_rx_valid_b;
  logic [7:0] exp_rx_byte_b;
  logic exp_frame_end_b;
  logic exp_frame_error_b;
  logic [3:0] ref_state_b;
  logic [3:0] ref_instr_b;
  logic ref_in_frame_b;
  logic [2:0] ref_bit_count_b;
  logic ref_rise_b;
  logic ref_fall_b;
  logic ref_test_reset_b;
  logic exp_bist_start_a;
  logic exp_bist_start_b;
  logic exp_tdo_c;
  logic exp_tdo_oe_c;
  logic exp_bist_start_c;
  logic exp_frame_start_c;
  logic exp_tx_load_c;
  logic exp_rx_valid_c;
  logic [7:0] exp_rx_byte_c;
  logic exp_frame_end_c;
  logic exp_frame_error_c;
  logic [3:0] ref_state_c;
  logic [3:0] ref_instr_c;
  logic ref_in_frame_c;
  logic [2:0] ref_bit_count_c;
  logic ref_rise_c;
  logic ref_fall_c;
  logic ref_test_reset_c;

  tb_jtag_ref #(
      .IDCODE_P(IDCODE_DEFAULT)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .tx_byte        (host_tx),
      .bist_result    (32'h0),
      .exp_bist_start (exp_bist_start_a),
      .exp_tdo        (exp_tdo_a),
      .exp_tdo_oe     (exp_tdo_oe_a),
      .exp_frame_start(exp_frame_start_a),
      .exp_tx_load    (exp_tx_load_a),
      .exp_rx_valid   (exp_rx_valid_a),
      .exp_rx_byte    (exp_rx_byte_a),
      .exp_frame_end  (exp_frame_end_a),
      .exp_frame_error(exp_frame_error_a),
      .state          (ref_state),
      .instruction    (ref_instr),
      .in_frame       (ref_in_frame),
      .bit_count      (ref_bit_count),
      .rise           (ref_rise),
      .fall           (ref_fall),
      .test_reset     (ref_test_reset)
  );

  tb_jtag_ref #(
      .IDCODE_P(IDCODE_OTHER)
  ) u_ref_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .tx_byte        (host_tx),
      .bist_result    (32'h0),
      .exp_bist_start (exp_bist_start_b),
      .exp_tdo        (exp_tdo_b),
      .exp_tdo_oe     (exp_tdo_oe_b),
      .exp_frame_start(exp_frame_start_b),
      .exp_tx_load    (exp_tx_load_b),
      .exp_rx_valid   (exp_rx_valid_b),
      .exp_rx_byte    (exp_rx_byte_b),
      .exp_frame_end  (exp_frame_end_b),
      .exp_frame_error(exp_frame_error_b),
      .state          (ref_state_b),
      .instruction    (ref_instr_b),
      .in_frame       (ref_in_frame_b),
      .bit_count      (ref_bit_count_b),
      .rise           (ref_rise_b),
      .fall           (ref_fall_b),
      .test_reset     (ref_test_reset_b)
  );

  tb_jtag_ref #(
      .IDCODE_P(IDCODE_DEFAULT)
  ) u_ref_c (
      .clk            (clk),
      .rst_n          (rst_n),
      .tck            (tck),
      .tms            (tms),
      .tdi            (tdi),
      .trst_n         (trst_n),
      .tx_byte        (host_tx),
      .bist_result    (bist_result_c),
      .exp_bist_start (exp_bist_start_c),
      .exp_tdo        (exp_tdo_c),
      .exp_tdo_oe     (exp_tdo_oe_c),
      .exp_frame_start(exp_frame_start_c),
      .exp_tx_load    (exp_tx_load_c),
      .exp_rx_valid   (exp_rx_valid_c),
      .exp_rx_byte    (exp_rx_byte_c),
      .exp_frame_end  (exp_frame_end_c),
      .exp_frame_error(exp_frame_error_c),
      .state          (ref_state_c),
      .instruction    (ref_instr_c),
      .in_frame       (ref_in_frame_c),
      .bit_count      (ref_bit_count_c),
      .rise           (ref_rise_c),
      .fall           (ref_fall_c),
      .test_reset     (ref_test_reset_c)
  );

  tb_jtag_driver #(
      .CLK_PS(CLK_PS),
      .FIRST_EDGE_PS(CLK_HALF_PS)
  ) u_drv (
      .clk   (clk),
      .tdo   (tdo_a),
      .tck   (tck),
      .tms   (tms),
      .tdi   (tdi),
      .trst_n(trst_n)
  );

  int unsigned cycle;
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  task automatic fail(input string what);
    $display("FAIL tb_jtag: cycle %0d %s", cycle, what);
    $fatal(1, "tb_jtag mismatch");
  endtask

  // --------------------------------------------- per-cycle comparison
  logic checking;
  // Bytes taken at the reference's tx_loads and received at the design's
  // rx_valids, in the frame in progress or last ended.
  logic [7:0] frame_tx[$];
  logic [7:0] frame_rx[$];
  logic [7:0] status_capture;
  // Set by any cycle of rst_ni low: the scan in progress is not judged at
  // the adapter (the cycle comparison still is).
  logic rst_seen;
  // MBIST: start pulses and the cycle of the last, the result vector taken
  // at the last Capture-DR rise with MBIST selected, and the entries that
  // must start nothing.
  int unsigned mbist_starts;
  int unsigned mbist_start_cycle;
  logic [31:0] mbist_capture_c;
  int unsigned mbist_update_ir_tms1;
  int unsigned mbist_update_dr_idle;
  // Coverage: TAP transitions (state, TMS) at detected rises, instructions
  // scanned, frame endings of each kind.
  bit transition_seen[32];
  int unsigned frames_ended;
  int unsigned errors_exit1;
  int unsigned errors_exit2;
  int unsigned errors_trst;
  int unsigned rst_in_frame;
  int unsigned empty_frames;
  int unsigned mid_byte_pauses;
  string summary;

  task automatic compare_bit(input string what, input logic got, input logic expected);
    if (got !== expected) fail($sformatf("%s is %b, expected %b", what, got, expected));
  endtask

  always @(negedge clk) begin
    // The host model offers a new byte every cycle; the byte set here is
    // the one sampled on the next rising edge.
    host_tx = 8'($urandom);
    bist_result_c = $urandom;
    if (checking) begin
      compare_bit("A bist_start", u_dut.u_jtag_tap.bist_start_o, exp_bist_start_a);
      compare_bit("B bist_start", u_dut_b.u_jtag_tap.bist_start_o, exp_bist_start_b);
      compare_bit("C bist_start", bist_start_c, exp_bist_start_c);
      compare_bit("C tdo", tdo_c, exp_tdo_c);
      compare_bit("C tdo_oe", tdo_oe_c, exp_tdo_oe_c);
      compare_bit("C frame_start", cmd_c.frame_start, exp_frame_start_c);
      compare_bit("C tx_load", cmd_c.tx_load, exp_tx_load_c);
      compare_bit("C rx_valid", cmd_c.rx_valid, exp_rx_valid_c);
      compare_bit("C frame_end", cmd_c.frame_end, exp_frame_end_c);
      compare_bit("C frame_error", cmd_c.frame_error, exp_frame_error_c);
      if (exp_rx_valid_c && cmd_c.rx_byte !== exp_rx_byte_c)
        fail($sformatf("C rx_byte %h, expected %h", cmd_c.rx_byte, exp_rx_byte_c));
      if (u_dut_c.u_tap_ctrl.state_o !== ref_state_c)
        fail($sformatf("C TAP state %h, expected %h", u_dut_c.u_tap_ctrl.state_o, ref_state_c));
      if (exp_bist_start_c) begin
        mbist_starts++;
        mbist_start_cycle = cycle;
      end
      if (ref_rise_c && ref_state_c == ST_CAPTURE_DR && ref_instr_c == INSTR_MBIST)
        mbist_capture_c = bist_result_c;
      if (ref_rise_c && ref_state_c == ST_UPDATE_IR && u_ref_c.tms_sync
          && ref_instr_c == INSTR_MBIST)
        mbist_update_ir_tms1++;
      if (ref_rise_c && ref_state_c == ST_UPDATE_DR && !u_ref_c.tms_sync
          && ref_instr_c == INSTR_MBIST)
        mbist_update_dr_idle++;
      compare_bit("A tdo", tdo_a, exp_tdo_a);
      compare_bit("A tdo_oe", tdo_oe_a, exp_tdo_oe_a);
      compare_bit("A frame_start", frame_start_a, exp_frame_start_a);
      compare_bit("A tx_load", tx_load_a, exp_tx_load_a);
      compare_bit("A rx_valid", rx_valid_a, exp_rx_valid_a);
      compare_bit("A frame_end", frame_end_a, exp_frame_end_a);
      compare_bit("A frame_error", frame_error_a, exp_frame_error_a);
      compare_bit("A refused", refused_a, 1'b0);
      if (exp_rx_valid_a && rx_byte_a !== exp_rx_byte_a)
        fail($sformatf("A rx_byte %h, expected %h", rx_byte_a, exp_rx_byte_a));
      if (u_dut.u_jtag_tap.u_tap_ctrl.state_o !== ref_state)
        fail($sformatf("A TAP state %h, expected %h", u_dut.u_jtag_tap.u_tap_ctrl.state_o, ref_state
             ));
      compare_bit("B tdo", tdo_b, exp_tdo_b);
      compare_bit("B tdo_oe", tdo_oe_b, exp_tdo_oe_b);
      compare_bit("B frame_start", frame_start_b, exp_frame_start_b);
      compare_bit("B tx_load", tx_load_b, exp_tx_load_b);
      compare_bit("B rx_valid", rx_valid_b, exp_rx_valid_b);
      compare_bit("B frame_end", frame_end_b, exp_frame_end_b);
      compare_bit("B frame_error", frame_error_b, exp_frame_error_b);
      compare_bit("B refused", refused_b, 1'b0);
      if (exp_rx_valid_b && rx_byte_b !== exp_rx_byte_b)
        fail($sformatf("B rx_byte %h, expected %h", rx_byte_b, exp_rx_byte_b));
      // TDO is 0 while not driven (section "Pins and parameters").
      if (!tdo_oe_a && tdo_a !== 1'b0) fail("A tdo not 0 while not enabled");
      // Transaction records and coverage.
      if (exp_frame_start_a) begin
        frame_tx.delete();
        frame_rx.delete();
      end
      if (exp_tx_load_a) frame_tx.push_back(host_tx);
      if (rx_valid_a) frame_rx.push_back(rx_byte_a);
      if (ref_rise && ref_state == ST_CAPTURE_DR && ref_instr == INSTR_STATUS)
        status_capture = host_tx;
      if (ref_rise) transition_seen[{ref_state, u_ref.tms_sync}] = 1'b1;
      if (exp_frame_end_a) begin
        frames_ended++;
        if (frame_tx.size() == 1) empty_frames++;
      end
      if (exp_frame_error_a) begin
        if (ref_test_reset) errors_trst++;
        else if (ref_state == ST_EXIT1_DR) errors_exit1++;
        else errors_exit2++;
      end
      if (ref_in_frame && ref_state == ST_PAUSE_DR && ref_bit_count != 3'd0 && ref_rise)
        mid_byte_pauses++;
      if (!rst_n && ref_in_frame) rst_in_frame++;
      if (!rst_n) rst_seen = 1'b1;
    end
  end

  function automatic logic [7:0] byte_of(input logic bits[$], input int unsigned first);
    logic [7:0] value;
    value = 8'd0;
    for (int i = 0; i < 8; i++) if (first + i < bits.size()) value[i] = bits[first+i];
    return value;
  endfunction

  // ----------------------------------------------------------- scans
  logic ir_bits[$];
  logic tdi_bits[$];
  logic no_pause[$];
  int capture_index;

  task automatic check_ir_capture(input logic [3:0] code);
    logic out[$];
    u_drv.begin_seq();
    u_drv.ir_scan(code);
    u_drv.run_seq();
    u_drv.shifted_out(out);
    if (out.size() != 4) fail($sformatf("IR scan shifted %0d bits", out.size()));
    if ({out[3], out[2], out[1], out[0]} !== 4'b0001)
      fail($sformatf("IR captured %b%b%b%b, expected 0001", out[3], out[2], out[1], out[0]));
    if (ref_instr != code) fail("reference instruction not loaded");
  endtask

  // A DR scan of 48 random bits with the current instruction, checked at the
  // adapter against what the page says the selected register holds.
  task automatic check_dr(input logic [3:0] code);
    logic in_bits[$];
    logic out[$];
    int unsigned length;
    int unsigned skip;
    logic [31:0] idcode_seen;
    in_bits.delete();
    repeat (48) in_bits.push_back(1'($urandom));
    no_pause.delete();
    u_drv.begin_seq();
    u_drv.dr_scan(in_bits, no_pause, 1'b0, capture_index);
    u_drv.run_seq();
    u_drv.shifted_out(out);
    if (out.size() != 48) fail("DR scan length");
    case (code)
      INSTR_IDCODE: begin
        for (int i = 0; i < 32; i++) idcode_seen[i] = out[i];
        if (idcode_seen !== IDCODE_DEFAULT)
          fail($sformatf("IDCODE read %h, expected %h", idcode_seen, IDCODE_DEFAULT));
        length = 32;
      end
      INSTR_MBIST: begin
        // elver_jtag_top ties the result vector to 0.
        for (int i = 0; i < 32; i++) idcode_seen[i] = out[i];
        if (idcode_seen !== 32'h0) fail($sformatf("MBIST read %h in elver_jtag_top", idcode_seen));
        length = 32;
      end
      INSTR_STATUS: begin
        if (byte_of(out, 0) !== status_capture)
          fail($sformatf("STATUS read %h, the host offered %h", byte_of(out, 0), status_capture));
        length = 8;
      end
      INSTR_CMD: begin
        // 48 bits: six bytes, each the byte taken at its tx_load.
        for (int n = 0; n < 6; n++) begin
          if (byte_of(out, 8 * n) !== frame_tx[n])
            fail($sformatf("CMD byte %0d out %h, taken %h", n, byte_of(out, 8 * n), frame_tx[n]));
          if (frame_rx[n] !== byte_of(in_bits, 8 * n))
            fail($sformatf("CMD byte %0d in %h, sent %h", n, frame_rx[n], byte_of(in_bits, 8 * n)));
        end
        length = 48;
      end
      default: begin
        if (out[0] !== 1'b0) fail($sformatf("BYPASS (code %h) did not capture 0", code));
        length = 1;
      end
    endcase
    // Past the register, TDI comes back delayed by its length.
    skip = length;
    for (int i = skip; i < 48; i++)
      if (out[i] !== in_bits[i-skip])
        fail($sformatf("code %h: bit %0d out is not TDI delayed by %0d", code, i, length));
  endtask

  // The second instance's IDCODE, sampled at its TDO on each TCK rise.
  logic tdo_b_at_rise[$];
  always @(posedge tck) tdo_b_at_rise.push_back(tdo_b);

  task automatic check_idcode_b();
    logic in_bits[$];
    logic [31:0] seen;
    int unsigned first;
    in_bits.delete();
    repeat (32) in_bits.push_back(1'b0);
    no_pause.delete();
    u_drv.begin_seq();
    u_drv.dr_scan(in_bits, no_pause, 1'b0, capture_index);
    tdo_b_at_rise.delete();
    u_drv.run_seq();
    first = u_drv.shift_index[0];
    for (int i = 0; i < 32; i++) seen[i] = tdo_b_at_rise[first+i];
    if (seen !== IDCODE_OTHER) fail($sformatf("second IDCODE %h, expected %h", seen, IDCODE_OTHER));
  endtask

  // A CMD frame of random length, pauses and ending; the adapter's view must
  // match the bytes the host offered and the bytes sent.
  task automatic cmd_frame(input int unsigned nbits, input int pause_percent,
                           input logic end_by_exit2, input logic trst_mid);
    logic in_bits[$];
    logic pauses[$];
    logic out[$];
    int unsigned bytes_out;
    in_bits.delete();
    pauses.delete();
    repeat (nbits) begin
      in_bits.push_back(1'($urandom));
      pauses.push_back($urandom_range(99) < pause_percent);
    end
    u_drv.begin_seq();
    u_drv.dr_scan(in_bits, pauses, end_by_exit2, capture_index);
    rst_seen = 1'b0;
    if (trst_mid) begin
      // TRST_N somewhere between the Capture-DR rise and the end.
      u_drv.trst_before = $urandom_range(u_drv.seq_tms.size() - 3, 3);
      u_drv.trst_toggle = 1'($urandom);
      u_drv.walk = ST_RESET;
    end
    u_drv.run_seq();
    if (trst_mid || rst_seen) return;
    u_drv.shifted_out(out);
    if (out.size() != nbits) fail("CMD shift count");
    bytes_out = (nbits + 7) / 8;
    if (frame_tx.size() != nbits / 8 + 1)
      fail($sformatf("%0d bits: %0d tx_loads", nbits, frame_tx.size()));
    if (frame_rx.size() != nbits / 8)
      fail($sformatf("%0d bits: %0d bytes received", nbits, frame_rx.size()));
    for (int n = 0; n < bytes_out; n++) begin
      for (int i = 0; i < 8 && 8 * n + i < nbits; i++)
      if (out[8*n+i] !== frame_tx[n][i]) fail($sformatf("CMD byte %0d bit %0d on TDO", n, i));
      if (8 * n + 8 <= nbits && frame_rx[n] !== byte_of(in_bits, 8 * n))
        fail($sformatf("CMD byte %0d received %h, sent %h", n, frame_rx[n], byte_of(in_bits, 8 * n)
             ));
    end
  endtask

  // The TAP alone: scan MBIST into the IR and enter Run-Test/Idle (a start
  // on the page's cycle), read the result register at the adapter, leave
  // Update-IR to Select-DR, enter Run-Test/Idle from Update-DR and stay
  // there (no start).
  logic tdo_c_at_rise[$];
  always @(posedge tck) tdo_c_at_rise.push_back(tdo_c);

  task automatic mbist_scans();
    logic in_bits[$];
    logic [31:0] seen_value;
    int unsigned starts_before;
    int unsigned rti_entry;
    int unsigned first;
    // IR scan ending Update-IR -> Run-Test/Idle: one start.
    starts_before = mbist_starts;
    u_drv.begin_seq();
    u_drv.ir_scan(INSTR_MBIST);
    rti_entry = u_drv.seq_tms.size() - 1;
    u_drv.run_seq();
    repeat (6) @(negedge clk);
    if (mbist_starts != starts_before + 1)
      fail($sformatf("MBIST IR scan gave %0d starts", mbist_starts - starts_before));
    else if (mbist_start_cycle != u_drv.seq_rise_cycle[rti_entry] + MBIST_START_AFTER_RISE)
      fail($sformatf(
           "MBIST start in cycle %0d, the TCK rise into Run-Test/Idle in cycle %0d",
           mbist_start_cycle,
           u_drv.seq_rise_cycle[rti_entry]
           ));
    // The result register at the adapter: the vector of the Capture-DR rise,
    // then TDI delayed by 32; entering Run-Test/Idle from Update-DR and
    // staying there start nothing.
    starts_before = mbist_starts;
    in_bits.delete();
    repeat (40) in_bits.push_back(1'($urandom));
    no_pause.delete();
    u_drv.begin_seq();
    u_drv.dr_scan(in_bits, no_pause, 1'($urandom), capture_index);
    repeat ($urandom_range(4)) u_drv.step(1'b0, 1'($urandom));
    tdo_c_at_rise.delete();
    u_drv.run_seq();
    first = u_drv.shift_index[0];
    for (int i = 0; i < 32; i++) seen_value[i] = tdo_c_at_rise[first+i];
    if (seen_value !== mbist_capture_c)
      fail($sformatf("MBIST read %h, the vector at Capture-DR was %h", seen_value, mbist_capture_c
           ));
    for (int i = 32; i < 40; i++)
      if (tdo_c_at_rise[first+i] !== in_bits[i-32]) fail("MBIST: TDI not delayed by 32");
    // Update-IR left with TMS 1, to Select-DR: no start.
    u_drv.begin_seq();
    u_drv.to_idle();
    u_drv.step(1'b1, 1'b0);  // Select-DR
    u_drv.step(1'b1, 1'b0);  // Select-IR
    u_drv.step(1'b0, 1'b0);  // Capture-IR
    u_drv.step(1'b0, 1'b0);  // Shift-IR
    for (int i = 0; i < 4; i++) u_drv.step(i == 3, INSTR_MBIST[i]);
    u_drv.step(1'b1, 1'b0);  // Update-IR
    u_drv.step(1'b1, 1'b0);  // Select-DR
    u_drv.step(1'b0, 1'b0);  // Capture-DR
    u_drv.step(1'b1, 1'b0);  // Exit1-DR
    u_drv.step(1'b1, 1'b0);  // Update-DR
    u_drv.step(1'b0, 1'b0);  // Run-Test/Idle
    u_drv.run_seq();
    repeat (6) @(negedge clk);
    if (mbist_starts != starts_before)
      fail($sformatf(
           "%0d MBIST starts without an entry from Update-IR", mbist_starts - starts_before));
  endtask

  task automatic random_walk(input int unsigned steps, input logic with_resets);
    u_drv.begin_seq();
    repeat (steps) begin
      // TMS biased towards staying, so that long shifts and pauses occur.
      u_drv.step(($urandom_range(99) < 40), 1'($urandom));
    end
    if (with_resets) begin
      u_drv.trst_before = $urandom_range(steps - 1);
      u_drv.trst_toggle = 1'($urandom);
    end
    u_drv.run_seq();
    u_drv.walk = ref_state;
  endtask

  // rst_ni low for a few cycles at a random point of the next sequence.
  task automatic reset_later(input int unsigned within_cycles);
    fork
      begin
        repeat ($urandom_range(within_cycles, 1)) @(negedge clk);
        rst_n = 1'b0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    join_none
  endtask

  // ------------------------------------------------------------ main
  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    checking = 1'b0;
    rst_n = 1'b0;
    u_drv.walk = ST_RESET;
    frames_ended = 0;
    errors_exit1 = 0;
    errors_exit2 = 0;
    errors_trst = 0;
    rst_in_frame = 0;
    empty_frames = 0;
    mid_byte_pauses = 0;
    mbist_starts = 0;
    mbist_start_cycle = 0;
    mbist_capture_c = '0;
    mbist_update_ir_tms1 = 0;
    mbist_update_dr_idle = 0;
    bist_result_c = '0;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    for (int mode = 0; mode < 4; mode++) begin
      u_drv.mode = mode;
      // IDCODE is the instruction after reset, without an IR scan.
      u_drv.begin_seq();
      u_drv.walk = ST_RESET;
      u_drv.step(1'b0, 1'b0);
      u_drv.run_seq();
      check_dr(INSTR_IDCODE);
      check_idcode_b();
      // Every code: IR capture value, then the register it selects.
      for (int code = 0; code < 16; code++) begin
        check_ir_capture(4'(code));
        check_dr(4'(code));
      end
      // Five TMS-high rises return to Test-Logic-Reset and IDCODE.
      u_drv.begin_seq();
      u_drv.step(1'b1, 1'b0);
      u_drv.run_seq();
      check_dr(INSTR_IDCODE);
    end

    for (int mode = 0; mode < 4; mode++) begin
      u_drv.mode = mode;
      repeat (4) mbist_scans();
    end

    // CMD frames: lengths 0 to 7 bytes with mid-byte ends, pauses at byte
    // boundaries and mid-byte, ends through Exit1-DR and Exit2-DR.
    for (int frame = 0; frame < CMD_FRAMES; frame++) begin
      int unsigned nbits;
      u_drv.mode = frame < 60 ? frame % 2 * 3 : (frame % 17 == 0 ? 2 : 1);
      if (ref_instr != INSTR_CMD || $urandom_range(9) == 0) check_ir_capture(INSTR_CMD);
      case ($urandom_range(
          3
      ))
        0: nbits = 8 * $urandom_range(7);
        1: nbits = $urandom_range(56);
        default: nbits = 8 * $urandom_range(4, 1);
      endcase
      if (frame % 9 == 4) reset_later(40 + 10 * nbits);
      cmd_frame(nbits, $urandom_range(1) ? 0 : 15, ($urandom_range(4) == 0), (frame % 7 == 3));
      // After a TRST_N or rst_ni the instruction is IDCODE again.
      repeat (4) @(negedge clk);
      u_drv.walk = ref_state;
    end

    // Random TMS walks through every state and transition, with TRST_N and
    // rst_ni in the middle.
    for (int part = 0; part < 8; part++) begin
      u_drv.mode = part % 4;
      if (part % 2 == 1) reset_later(2000);
      random_walk(WALK_STEPS / 8, part % 2 == 0);
      repeat (8) @(negedge clk);
      u_drv.walk = ref_state;
    end

    foreach (transition_seen[i])
    if (!transition_seen[i])
      fail($sformatf("TAP transition from state %h with TMS %0d never taken", i / 2, i % 2));
    summary = $sformatf(
        "%0d frames ended, %0d Exit1, %0d Exit2 and %0d TRST framing errors, ",
        frames_ended,
        errors_exit1,
        errors_exit2,
        errors_trst
    );
    summary = {
      summary, $sformatf("%0d resets in a frame, %0d empty frames, ", rst_in_frame, empty_frames)
    };
    summary = {
      summary, $sformatf("%0d mid-byte pauses, %0d TCK rises", mid_byte_pauses, u_drv.rises)
    };
    summary = {
      summary,
      $sformatf(
          ", %0d MBIST starts, %0d Update-IR exits to Select-DR and %0d Update-DR entries into Run-Test/Idle with MBIST",
          mbist_starts,
          mbist_update_ir_tms1,
          mbist_update_dr_idle
      )
    };
    if (mbist_starts < 20 || mbist_update_ir_tms1 < 10 || mbist_update_dr_idle < 10)
      fail({"coverage: ", summary});
    if (frames_ended < 100 || errors_exit1 < 10 || errors_exit2 < 5 || errors_trst < 5
        || rst_in_frame < 3 || empty_frames < 5 || mid_byte_pauses < 10)
      fail({"coverage: ", summary});
    $display("tb_jtag: %s", summary);
    done = 1'b1;
  end

endmodule
