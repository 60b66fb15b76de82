// Unit bench for elver_cmd_arb: two front-end stubs (SPI and JTAG) start
// frames at random and aimed cycles, a core stub offers a new byte every
// cycle; the core port and the byte each front end sees are compared every
// cycle with a reference of the JTAG page, section "Command-port arbiter",
// and the cross-transport ABORT output with the system page, section 3;
// directed frames check the ABORT cases against values written from them.
module tb_jtag_arb;
  localparam longint CLK_HALF_PS = 10173;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned RUN_CYCLES = 600000;
  localparam int unsigned SEED = 2718;
  localparam logic [7:0] REFUSAL = 8'hFF;
  // Host command ABORT (sequencer specification, section 12) and another
  // command code, RUN.
  localparam logic [7:0] CMD_ABORT = 8'h31;
  localparam logic [7:0] CMD_RUN = 8'h30;
  localparam int SIDE_SPI = 0;
  localparam int SIDE_JTAG = 1;
  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_SPI = 2'd1;
  localparam logic [1:0] OWNER_JTAG = 2'd2;

  logic clk;
  logic done;
  logic rst_n;

  tb_unit_shell #(
      .NAME("tb_jtag_arb"),
      .WATCHDOG_CYCLES(WATCHDOG_CYCLES)
  ) u_shell (
      .clk   (clk),
      .done_a(done),
      .done_b(1'b1)
  );

  elver_cmd_if spi_bus ();
  elver_cmd_if jtag_bus ();
  elver_cmd_if core_bus ();

  logic cross_abort;

  elver_cmd_arb u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .spi    (spi_bus.host),
      .jtag   (jtag_bus.host),
      .core   (core_bus.front),
      .abort_o(cross_abort)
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
    $display("FAIL tb_jtag_arb: cycle %0d %s", cycle, what);
    $fatal(1, "tb_jtag_arb mismatch");
  endtask

  // ------------------------------------------------ front-end stubs
  // Events of each side in the current cycle.
  logic       ev_start    [2];
  logic       ev_load     [2];
  logic       ev_rx       [2];
  logic [7:0] ev_rx_byte  [2];
  logic       ev_end      [2];
  logic       ev_error    [2];
  logic       ev_refused  [2];
  logic [7:0] core_tx;
  // Stub state: in a frame, cycles to the next event, bytes left, gap.
  logic       stub_in     [2];
  int         stub_count  [2];
  int         stub_bytes  [2];
  int         stub_gap    [2];
  logic       stub_rx_next[2];
  logic       stub_mid    [2];

  task automatic stub_reset();
    for (int s = 0; s < 2; s++) begin
      stub_in[s] = 1'b0;
      stub_gap[s] = $urandom_range(30);
      stub_rx_next[s] = 1'b0;
      stub_mid[s] = 1'b0;
    end
  endtask

  // One cycle of one stub: the cmd_if event rules of elver_cmd_if (start
  // with a tx_load, a byte cycle after each eighth-bit tx_load, one end or
  // error).
  task automatic stub_cycle(input int s);
    int other;
    other = 1 - s;
    ev_start[s] = 1'b0;
    ev_load[s] = 1'b0;
    ev_rx[s] = stub_rx_next[s];
    // ABORT often enough to meet it as a command byte and as payload.
    ev_rx_byte[s] = ($urandom_range(3) == 0) ? CMD_ABORT : 8'($urandom);
    ev_end[s] = 1'b0;
    ev_error[s] = 1'b0;
    ev_refused[s] = $urandom_range(999) == 0;
    stub_rx_next[s] = 1'b0;
    if (!stub_in[s]) begin
      if (stub_gap[s] == 0) begin
        ev_start[s] = 1'b1;
        ev_load[s] = 1'b1;
        stub_in[s] = 1'b1;
        stub_bytes[s] = $urandom_range(4);
        stub_count[s] = $urandom_range(14, 2);
        stub_mid[s] = 1'b0;
      end else begin
        stub_gap[s]--;
      end
    end else begin
      stub_count[s]--;
      if (stub_count[s] == 0) begin
        if (stub_bytes[s] > 0 && !stub_mid[s]) begin
          ev_load[s] = 1'b1;
          stub_rx_next[s] = 1'b1;
          stub_bytes[s]--;
          stub_count[s] = $urandom_range(14, 2);
          // Now and then the frame ends partway into the next byte.
          if (stub_bytes[s] == 0 && $urandom_range(3) == 0) stub_mid[s] = 1'b1;
          // Aim the other side's start at this side's end, now and then.
          if (stub_bytes[s] == 0 && !stub_in[other] && $urandom_range(2) == 0)
            stub_gap[other] = stub_count[s];
        end else begin
          if (stub_mid[s]) ev_error[s] = 1'b1;
          else ev_end[s] = 1'b1;
          stub_in[s]  = 1'b0;
          stub_gap[s] = $urandom_range(3) == 0 ? 0 : $urandom_range(30);
          // Ties: both idle sides start in the same cycle, now and then.
          if (!stub_in[other] && $urandom_range(3) == 0) stub_gap[other] = stub_gap[s];
        end
      end
    end
  endtask

  task automatic drive();
    spi_bus.frame_start = ev_start[SIDE_SPI];
    spi_bus.tx_load = ev_load[SIDE_SPI];
    spi_bus.rx_valid = ev_rx[SIDE_SPI];
    spi_bus.rx_byte = ev_rx_byte[SIDE_SPI];
    spi_bus.frame_end = ev_end[SIDE_SPI];
    spi_bus.frame_error = ev_error[SIDE_SPI];
    spi_bus.refused = ev_refused[SIDE_SPI];
    jtag_bus.frame_start = ev_start[SIDE_JTAG];
    jtag_bus.tx_load = ev_load[SIDE_JTAG];
    jtag_bus.rx_valid = ev_rx[SIDE_JTAG];
    jtag_bus.rx_byte = ev_rx_byte[SIDE_JTAG];
    jtag_bus.frame_end = ev_end[SIDE_JTAG];
    jtag_bus.frame_error = ev_error[SIDE_JTAG];
    jtag_bus.refused = ev_refused[SIDE_JTAG];
    core_bus.tx_byte = core_tx;
  endtask

  // ------------------------------------------------------ reference
  logic [1:0] owner_q;
  logic       refused_q   [2];
  logic       grant       [2];
  logic       refuse      [2];
  logic [1:0] source;
  logic       exp_start;
  logic       exp_load;
  logic       exp_rx;
  logic [7:0] exp_rx_byte;
  logic       exp_end;
  logic       exp_error;
  logic       exp_refused;
  logic [7:0] exp_tx_seen [2];
  // A refused frame whose command byte (its first complete byte) is due.
  logic       cmd_due_q   [2];
  logic       exp_abort;

  always_comb begin
    grant[SIDE_SPI]   = owner_q == OWNER_NONE && ev_start[SIDE_SPI];
    // SPI wins a tie.
    grant[SIDE_JTAG]  = owner_q == OWNER_NONE && ev_start[SIDE_JTAG] && !ev_start[SIDE_SPI];
    refuse[SIDE_SPI]  = ev_start[SIDE_SPI] && !grant[SIDE_SPI];
    refuse[SIDE_JTAG] = ev_start[SIDE_JTAG] && !grant[SIDE_JTAG];
    if (owner_q != OWNER_NONE) source = owner_q;
    else if (grant[SIDE_SPI]) source = OWNER_SPI;
    else if (grant[SIDE_JTAG]) source = OWNER_JTAG;
    else source = OWNER_NONE;
    exp_start = grant[SIDE_SPI] || grant[SIDE_JTAG];
    exp_load = 1'b0;
    exp_rx = 1'b0;
    exp_rx_byte = 8'd0;
    exp_end = 1'b0;
    exp_error = 1'b0;
    if (source != OWNER_NONE) begin
      exp_load = ev_load[source-1];
      exp_rx = ev_rx[source-1];
      exp_rx_byte = ev_rx_byte[source-1];
      exp_end = ev_end[source-1];
      exp_error = ev_error[source-1];
    end
    exp_refused = refuse[SIDE_SPI] || refuse[SIDE_JTAG] || ev_refused[SIDE_SPI]
        || ev_refused[SIDE_JTAG];
    exp_tx_seen[SIDE_SPI] = (refused_q[SIDE_SPI] || refuse[SIDE_SPI] || owner_q == OWNER_JTAG
                             || grant[SIDE_JTAG]) ? REFUSAL : core_tx;
    exp_tx_seen[SIDE_JTAG] = (refused_q[SIDE_JTAG] || refuse[SIDE_JTAG] || owner_q == OWNER_SPI
                              || grant[SIDE_SPI]) ? REFUSAL : core_tx;
    // Cross-transport ABORT: only the command byte of a refused frame, and
    // only when it is ABORT, in its byte cycle.
    exp_abort = 1'b0;
    for (int s = 0; s < 2; s++)
    if (cmd_due_q[s] && ev_rx[s] && ev_rx_byte[s] == CMD_ABORT) exp_abort = 1'b1;
  end

  // Coverage of the page's cases.
  int unsigned cov_tie;
  int unsigned cov_spi_refused;
  int unsigned cov_jtag_refused;
  int unsigned cov_end_and_start;
  int unsigned cov_regrant;
  int unsigned cov_granted[2];
  int unsigned cov_refused_error;
  int unsigned cov_abort[2];
  int unsigned cov_abort_payload;
  int unsigned cov_abort_granted;
  int unsigned cov_other_cmd;
  string summary;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
      refused_q[SIDE_SPI] <= 1'b0;
      refused_q[SIDE_JTAG] <= 1'b0;
      cmd_due_q[SIDE_SPI] <= 1'b0;
      cmd_due_q[SIDE_JTAG] <= 1'b0;
    end else begin
      if (grant[SIDE_SPI]) owner_q <= OWNER_SPI;
      else if (grant[SIDE_JTAG]) owner_q <= OWNER_JTAG;
      else if (owner_q != OWNER_NONE && (ev_end[owner_q-1] || ev_error[owner_q-1]))
        owner_q <= OWNER_NONE;
      for (int s = 0; s < 2; s++) begin
        if (refuse[s]) refused_q[s] <= 1'b1;
        else if (ev_end[s] || ev_error[s]) refused_q[s] <= 1'b0;
        if (refuse[s]) cmd_due_q[s] <= 1'b1;
        else if (ev_rx[s] || ev_end[s] || ev_error[s]) cmd_due_q[s] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------- comparison
  task automatic compare_bit(input string what, input logic got, input logic expected);
    if (got !== expected) fail($sformatf("%s is %b, expected %b", what, got, expected));
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      compare_bit("core frame_start", core_bus.frame_start, exp_start);
      compare_bit("core tx_load", core_bus.tx_load, exp_load);
      compare_bit("core rx_valid", core_bus.rx_valid, exp_rx);
      compare_bit("core frame_end", core_bus.frame_end, exp_end);
      compare_bit("core frame_error", core_bus.frame_error, exp_error);
      compare_bit("core refused", core_bus.refused, exp_refused);
      compare_bit("abort_o", cross_abort, exp_abort);
      if (exp_rx && core_bus.rx_byte !== exp_rx_byte)
        fail($sformatf("core rx_byte %h, expected %h", core_bus.rx_byte, exp_rx_byte));
      if (spi_bus.tx_byte !== exp_tx_seen[SIDE_SPI])
        fail($sformatf("SPI tx_byte %h, expected %h", spi_bus.tx_byte, exp_tx_seen[SIDE_SPI]));
      if (jtag_bus.tx_byte !== exp_tx_seen[SIDE_JTAG])
        fail($sformatf("JTAG tx_byte %h, expected %h", jtag_bus.tx_byte, exp_tx_seen[SIDE_JTAG]));
      if (owner_q == OWNER_NONE && ev_start[SIDE_SPI] && ev_start[SIDE_JTAG]) cov_tie++;
      if (refuse[SIDE_SPI]) cov_spi_refused++;
      if (refuse[SIDE_JTAG]) cov_jtag_refused++;
      if (owner_q != OWNER_NONE && (ev_end[owner_q-1] || ev_error[owner_q-1])
          && ev_start[2-owner_q])
        cov_end_and_start++;
      if (grant[SIDE_SPI] && refused_q[SIDE_JTAG]) cov_regrant++;
      if (grant[SIDE_JTAG] && refused_q[SIDE_SPI]) cov_regrant++;
      if (grant[SIDE_SPI]) cov_granted[SIDE_SPI]++;
      if (grant[SIDE_JTAG]) cov_granted[SIDE_JTAG]++;
      if ((refused_q[SIDE_SPI] && ev_error[SIDE_SPI]) || (refused_q[SIDE_JTAG]
                                                           && ev_error[SIDE_JTAG]))
        cov_refused_error++;
      for (int s = 0; s < 2; s++) begin
        if (cmd_due_q[s] && ev_rx[s] && ev_rx_byte[s] == CMD_ABORT) cov_abort[s]++;
        if (cmd_due_q[s] && ev_rx[s] && ev_rx_byte[s] != CMD_ABORT) cov_other_cmd++;
        if (refused_q[s] && !cmd_due_q[s] && ev_rx[s] && ev_rx_byte[s] == CMD_ABORT)
          cov_abort_payload++;
        if (owner_q == 2'(s + 1) && ev_rx[s] && ev_rx_byte[s] == CMD_ABORT) cov_abort_granted++;
      end
    end
  end

  // ------------------------------------------------ directed ABORT frames
  // One directed cycle: the events set by the caller reach the arbiter, and
  // abort_o must be the value that the system page, section 3, gives for the
  // cycle (besides the reference's comparison of every output).
  int unsigned directed_checks;
  int unsigned directed_aborts;

  task automatic quiet();
    for (int s = 0; s < 2; s++) begin
      ev_start[s] = 1'b0;
      ev_load[s] = 1'b0;
      ev_rx[s] = 1'b0;
      ev_rx_byte[s] = 8'd0;
      ev_end[s] = 1'b0;
      ev_error[s] = 1'b0;
      ev_refused[s] = 1'b0;
    end
  endtask

  task automatic dir_cycle(input logic expect_abort, input string what);
    core_tx = 8'($urandom);
    drive();
    @(negedge clk);
    if (cross_abort !== expect_abort)
      fail($sformatf("%s: abort_o %b, expected %b", what, cross_abort, expect_abort));
    directed_checks++;
    if (expect_abort) directed_aborts++;
    @(posedge clk);
    #1;
    quiet();
  endtask

  task automatic dir_start(input int s);
    ev_start[s] = 1'b1;
    ev_load[s]  = 1'b1;
  endtask

  // A byte of side s: its eighth-bit tx_load, then its byte cycle, in which
  // abort_o must be expect_abort.
  task automatic dir_byte(input int s, input logic [7:0] value, input logic expect_abort,
                          input string what);
    ev_load[s] = 1'b1;
    dir_cycle(1'b0, {what, ", eighth bit"});
    ev_rx[s] = 1'b1;
    ev_rx_byte[s] = value;
    dir_cycle(expect_abort, what);
  endtask

  task automatic dir_end(input int s);
    ev_end[s] = 1'b1;
    dir_cycle(1'b0, "frame end");
  endtask

  task automatic directed_aborts_run();
    string name[2];
    name[SIDE_SPI]  = "SPI";
    name[SIDE_JTAG] = "JTAG";
    quiet();
    rst_n = 1'b0;
    repeat (3) dir_cycle(1'b0, "reset");
    rst_n = 1'b1;
    dir_cycle(1'b0, "idle");
    for (int owner = 0; owner < 2; owner++) begin
      int other;
      other = 1 - owner;
      // The owner's frame starts; the other's starts later and is refused.
      dir_start(owner);
      dir_cycle(1'b0, {name[owner], " frame granted"});
      dir_cycle(1'b0, "idle");
      dir_start(other);
      dir_cycle(1'b0, {name[other], " frame refused"});
      // Its command byte is ABORT: abort_o in the byte cycle.
      dir_byte(other, CMD_ABORT, 1'b1, {name[other], " refused ABORT command byte"});
      // The owner's own ABORT byte reaches the core, not abort_o.
      dir_byte(owner, CMD_ABORT, 1'b0, {name[owner], " granted ABORT payload"});
      // A later ABORT byte of the refused frame is payload.
      dir_byte(other, CMD_ABORT, 1'b0, {name[other], " refused frame, ABORT as byte 1"});
      dir_byte(other, CMD_ABORT, 1'b0, {name[other], " refused frame, ABORT as byte 2"});
      dir_end(other);
      dir_end(owner);
      // A refused frame with another command byte, then ABORT as payload.
      dir_start(owner);
      dir_cycle(1'b0, {name[owner], " frame granted"});
      dir_start(other);
      dir_cycle(1'b0, {name[other], " frame refused"});
      dir_byte(other, CMD_RUN, 1'b0, {name[other], " refused RUN command byte"});
      dir_byte(other, CMD_ABORT, 1'b0, {name[other], " refused RUN frame, ABORT as byte 1"});
      dir_end(other);
      dir_end(owner);
      // The refused frame goes on after the owner's has ended: its command
      // byte still counts.
      dir_start(owner);
      dir_cycle(1'b0, {name[owner], " frame granted"});
      dir_start(other);
      dir_cycle(1'b0, {name[other], " frame refused"});
      dir_end(owner);
      dir_cycle(1'b0, "idle");
      dir_byte(other, CMD_ABORT, 1'b1, {name[other], " refused ABORT after the owner's end"});
      dir_end(other);
      // A refused frame ending with no byte; the next frame of that front
      // end is granted and its ABORT goes to the core.
      dir_start(owner);
      dir_cycle(1'b0, {name[owner], " frame granted"});
      dir_start(other);
      dir_cycle(1'b0, {name[other], " frame refused"});
      dir_end(other);
      dir_end(owner);
      dir_start(other);
      dir_cycle(1'b0, {name[other], " frame granted"});
      dir_byte(other, CMD_ABORT, 1'b0, {name[other], " granted ABORT command byte"});
      dir_end(other);
    end
    // Ties at frame start: SPI wins, the JTAG frame is refused.
    dir_start(SIDE_SPI);
    dir_start(SIDE_JTAG);
    dir_cycle(1'b0, "tie");
    ev_load[SIDE_SPI]  = 1'b1;
    ev_load[SIDE_JTAG] = 1'b1;
    dir_cycle(1'b0, "tie, eighth bits");
    ev_rx[SIDE_SPI] = 1'b1;
    ev_rx_byte[SIDE_SPI] = CMD_RUN;
    ev_rx[SIDE_JTAG] = 1'b1;
    ev_rx_byte[SIDE_JTAG] = CMD_ABORT;
    dir_cycle(1'b1, "tie, JTAG refused ABORT with the SPI command byte");
    dir_end(SIDE_JTAG);
    dir_end(SIDE_SPI);
    dir_start(SIDE_SPI);
    dir_start(SIDE_JTAG);
    dir_cycle(1'b0, "tie");
    dir_byte(SIDE_SPI, CMD_ABORT, 1'b0, "tie, SPI granted ABORT command byte");
    dir_byte(SIDE_JTAG, CMD_RUN, 1'b0, "tie, JTAG refused RUN command byte");
    dir_end(SIDE_SPI);
    dir_end(SIDE_JTAG);
    dir_start(SIDE_SPI);
    dir_start(SIDE_JTAG);
    dir_cycle(1'b0, "tie");
    dir_byte(SIDE_JTAG, CMD_ABORT, 1'b1, "tie, JTAG refused ABORT command byte");
    dir_end(SIDE_JTAG);
    dir_end(SIDE_SPI);
    dir_cycle(1'b0, "idle");
  endtask

  // ----------------------------------------------------------- main
  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    rst_n = 1'b0;
    cov_tie = 0;
    cov_spi_refused = 0;
    cov_jtag_refused = 0;
    cov_end_and_start = 0;
    cov_regrant = 0;
    cov_granted[0] = 0;
    cov_granted[1] = 0;
    cov_refused_error = 0;
    cov_abort[0] = 0;
    cov_abort[1] = 0;
    cov_abort_payload = 0;
    cov_abort_granted = 0;
    cov_other_cmd = 0;
    directed_checks = 0;
    directed_aborts = 0;
    stub_reset();
    for (int s = 0; s < 2; s++) begin
      ev_start[s] = 1'b0;
      ev_load[s] = 1'b0;
      ev_rx[s] = 1'b0;
      ev_rx_byte[s] = 8'd0;
      ev_end[s] = 1'b0;
      ev_error[s] = 1'b0;
      ev_refused[s] = 1'b0;
    end
    core_tx = 8'd0;
    drive();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned n = 0; n < RUN_CYCLES; n++) begin
      @(posedge clk);
      #1;
      // rst_ni in operation, now and then; the stubs restart with it.
      if ($urandom_range(19999) == 0) begin
        rst_n = 1'b0;
        stub_reset();
      end else if (!rst_n) begin
        rst_n = 1'b1;
      end
      if (rst_n) begin
        stub_cycle(SIDE_SPI);
        stub_cycle(SIDE_JTAG);
      end else begin
        for (int s = 0; s < 2; s++) begin
          ev_start[s] = 1'b0;
          ev_load[s] = 1'b0;
          ev_rx[s] = 1'b0;
          ev_end[s] = 1'b0;
          ev_error[s] = 1'b0;
          ev_refused[s] = 1'b0;
        end
      end
      core_tx = 8'($urandom);
      drive();
    end
    summary = $sformatf("%0d ties, %0d SPI and %0d JTAG refused, ", cov_tie, cov_spi_refused,
                        cov_jtag_refused);
    summary = {
      summary, $sformatf("%0d end-and-start, %0d regrants, ", cov_end_and_start, cov_regrant)
    };
    summary = {
      summary,
      $sformatf(
          "%0d SPI and %0d JTAG grants, %0d refused errors",
          cov_granted[0],
          cov_granted[1],
          cov_refused_error
      )
    };
    if (cov_tie < 50 || cov_spi_refused < 50 || cov_jtag_refused < 50 || cov_end_and_start < 50
        || cov_regrant < 20 || cov_granted[0] < 1000 || cov_granted[1] < 1000
        || cov_refused_error < 20)
      fail({"coverage: ", summary});
    $display("tb_jtag_arb: %s", summary);
    summary = $sformatf(
        "%0d SPI and %0d JTAG refused ABORT commands, %0d ABORT payload bytes of refused frames, ",
        cov_abort[0],
        cov_abort[1],
        cov_abort_payload
    );
    summary = {
      summary,
      $sformatf(
          "%0d ABORT bytes of granted frames, %0d other refused commands",
          cov_abort_granted,
          cov_other_cmd
      )
    };
    if (cov_abort[0] < 50 || cov_abort[1] < 50 || cov_abort_payload < 50 || cov_abort_granted < 50
        || cov_other_cmd < 50)
      fail({"coverage: ", summary});
    $display("tb_jtag_arb: %s", summary);
    directed_aborts_run();
    if (directed_aborts != 6)
      fail($sformatf("6 directed ABORTs expected, %0d ran", directed_aborts));
    $display("tb_jtag_arb: %0d directed cycles checked, %0d cross-transport ABORTs",
             directed_checks, directed_aborts);
    done = 1'b1;
  end

endmodule
