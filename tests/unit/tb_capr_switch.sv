// Unit bench of the capture read owner switch, from the elver-seq
// specification, section 8 (FIFO, owner switch): a reference owner and the
// routing of both readers, compared with elver_capr_switch in every cycle.
module tb_capr_switch;
  import elver_pkg::*;

  localparam int unsigned CLK_HALF_PS = 10_172;
  localparam int unsigned SEED = 32'h5eed_c5a1;
  localparam int unsigned CYCLES = 300_000;
  localparam int unsigned SEGMENT_CYCLES = 2_000;
  localparam int unsigned MAX_REPORTS = 8;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;
  localparam logic OWNER_HOST = 1'b0;
  localparam logic OWNER_DRAIN = 1'b1;

  logic clk = 1'b0;
  logic rst_n;
  logic drain_req;
  logic drain_owner;

  elver_capr_if fifo_bus ();
  elver_capr_if host_bus ();
  elver_capr_if drain_bus ();

  elver_capr_switch dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .drain_req_i  (drain_req),
      .drain_owner_o(drain_owner),
      .fifo         (fifo_bus.reader),
      .host         (host_bus.fifo),
      .drain        (drain_bus.fifo)
  );

  always #(CLK_HALF_PS) clk = ~clk;

  int unsigned mismatches = 0;
  longint unsigned cycle = 0;
  int unsigned seen_switch_to_drain = 0;
  int unsigned seen_switch_to_host = 0;
  int unsigned seen_held_by_pending = 0;
  int unsigned seen_held_by_take = 0;
  int unsigned seen_ignored_op = 0;

  function automatic void check(string what, logic [63:0] actual, logic [63:0] expected);
    if (actual !== expected) begin
      mismatches++;
      if (mismatches <= MAX_REPORTS)
        $display(
            "FAIL tb_capr_switch: cycle %0d %s is %h, expected %h", cycle, what, actual, expected
        );
    end
  endfunction

  // Stimulus rates of the current segment, per mille.
  int unsigned pending_pm, take_pm, req_flip_pm, op_pm, stray_pm;
  logic ref_owner;
  logic prev_pending, prev_owner_take, prev_req, prev_rst;

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b0;
    drain_req = 1'b0;
    ref_owner = OWNER_HOST;
    prev_rst = 1'b0;
    for (int c = 0; c < int'(CYCLES); c++) begin
      @(negedge clk);
      cycle++;
      // The edge just passed: reference owner from the previous cycle.
      if (!prev_rst) ref_owner = OWNER_HOST;
      else if (!prev_pending && !prev_owner_take) begin
        if (ref_owner != prev_req) begin
          if (prev_req) seen_switch_to_drain++;
          else seen_switch_to_host++;
        end
        ref_owner = prev_req;
      end else if (ref_owner != prev_req) begin
        if (prev_pending) seen_held_by_pending++;
        else seen_held_by_take++;
      end
      if (c % SEGMENT_CYCLES == 0) begin
        pending_pm = $urandom_range(950, 50);
        take_pm = $urandom_range(500, 0);
        req_flip_pm = $urandom_range(200, 5);
        op_pm = $urandom_range(300, 0);
        stray_pm = $urandom_range(200, 0);
      end
      // Inputs of this cycle: a random FIFO side, random readers.
      rst_n = !(($urandom_range(9999, 0) == 0) || c < 3);
      if ($urandom_range(999, 0) < req_flip_pm) drain_req = !drain_req;
      fifo_bus.head_valid = $urandom_range(1, 0);
      fifo_bus.head_record = {$urandom, $urandom};
      fifo_bus.head_record = fifo_bus.head_valid ? fifo_bus.head_record : '0;
      fifo_bus.level = LEVEL_W'($urandom_range(CAP_DEPTH, 0));
      fifo_bus.overflow = $urandom_range(1, 0);
      fifo_bus.dropped_count = COUNT_W'($urandom);
      fifo_bus.pending = $urandom_range(999, 0) < pending_pm;
      fifo_bus.flush = $urandom_range(99, 0) == 0;
      // The owner takes only a valid head, as the readers do; the other
      // reader's handshakes are stray and must be ignored.
      host_bus.take = (ref_owner == OWNER_HOST) ?
          (fifo_bus.head_valid && ($urandom_range(999, 0) < take_pm)) :
          ($urandom_range(999, 0) < stray_pm);
      drain_bus.take = (ref_owner == OWNER_DRAIN) ?
          (fifo_bus.head_valid && ($urandom_range(999, 0) < take_pm)) :
          ($urandom_range(999, 0) < stray_pm);
      host_bus.commit = $urandom_range(999, 0) < op_pm;
      host_bus.rewind = $urandom_range(999, 0) < op_pm / 4;
      drain_bus.commit = $urandom_range(999, 0) < op_pm;
      drain_bus.rewind = $urandom_range(999, 0) < op_pm / 4;
      host_bus.clear_fifo = $urandom_range(99, 0) == 0;
      host_bus.clear_flags = $urandom_range(99, 0) == 0;
      drain_bus.clear_fifo = $urandom_range(99, 0) == 0;
      drain_bus.clear_flags = $urandom_range(99, 0) == 0;
      if ((ref_owner == OWNER_HOST) && (drain_bus.take || drain_bus.commit || drain_bus.rewind))
        seen_ignored_op++;
      #1;
      // Outputs of this cycle.
      if (prev_rst) begin
        check("drain_owner_o", drain_owner, ref_owner);
        check("fifo.take", fifo_bus.take,
              (ref_owner == OWNER_DRAIN) ? drain_bus.take : host_bus.take);
        check("fifo.commit", fifo_bus.commit,
              (ref_owner == OWNER_DRAIN) ? drain_bus.commit : host_bus.commit);
        check("fifo.rewind", fifo_bus.rewind,
              (ref_owner == OWNER_DRAIN) ? drain_bus.rewind : host_bus.rewind);
        // The clears are host commands: they pass whoever owns the FIFO.
        check("fifo.clear_fifo", fifo_bus.clear_fifo, host_bus.clear_fifo);
        check("fifo.clear_flags", fifo_bus.clear_flags, host_bus.clear_flags);
        // The reader that does not own the FIFO sees it empty.
        check("host.head_valid", host_bus.head_valid,
              (ref_owner == OWNER_HOST) && fifo_bus.head_valid);
        check("host.head_record", host_bus.head_record,
              (ref_owner == OWNER_HOST) ? fifo_bus.head_record : '0);
        check("drain.head_valid", drain_bus.head_valid,
              (ref_owner == OWNER_DRAIN) && fifo_bus.head_valid);
        check("drain.head_record", drain_bus.head_record,
              (ref_owner == OWNER_DRAIN) ? fifo_bus.head_record : '0);
        // Interpretation (the specification lists level, overflow, dropped
        // count and flush for both readers): the owner also sees pending.
        if (ref_owner == OWNER_HOST) check("host.pending", host_bus.pending, fifo_bus.pending);
        else check("drain.pending", drain_bus.pending, fifo_bus.pending);
        check("host.level", host_bus.level, fifo_bus.level);
        check("drain.level", drain_bus.level, fifo_bus.level);
        check("host.overflow", host_bus.overflow, fifo_bus.overflow);
        check("drain.overflow", drain_bus.overflow, fifo_bus.overflow);
        check("host.dropped_count", host_bus.dropped_count, fifo_bus.dropped_count);
        check("drain.dropped_count", drain_bus.dropped_count, fifo_bus.dropped_count);
        check("host.flush", host_bus.flush, fifo_bus.flush);
        check("drain.flush", drain_bus.flush, fifo_bus.flush);
      end else begin
        check("drain_owner_o after reset", drain_owner, OWNER_HOST);
      end
      prev_pending = fifo_bus.pending;
      prev_owner_take = (ref_owner == OWNER_DRAIN) ? drain_bus.take : host_bus.take;
      prev_req = drain_req;
      prev_rst = rst_n;
    end
    $display("switches to drain %0d, to host %0d, held by pending %0d, by a take %0d",
             seen_switch_to_drain, seen_switch_to_host, seen_held_by_pending, seen_held_by_take);
    if (seen_switch_to_drain == 0 || seen_switch_to_host == 0 || seen_held_by_pending == 0
        || seen_held_by_take == 0 || seen_ignored_op == 0) begin
      $display("FAIL tb_capr_switch: a switching case was never reached");
      $fatal(1, "coverage");
    end
    if (mismatches != 0) $fatal(1, "FAIL tb_capr_switch: %0d mismatches", mismatches);
    $display("PASS tb_capr_switch");
    $finish;
  end

endmodule
