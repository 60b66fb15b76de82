// Unit bench for elver_apb_dec: random APB transfers to every region, with
// slave models that add wait states, checked every cycle against a reference
// written from the system page, section 5 (APB address map).
module tb_apb_dec_env
  import elver_sys_pkg::*;
#(
    parameter logic [APB_SLAVES-1:0] PRESENT = '1,
    parameter string ENV_NAME = "all regions",
    parameter int unsigned SEED = 1,
    parameter int unsigned TRANSFERS = 20000
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned REGIONS = 1 << REGION_SEL_W;
  // Longest wait the slave models add; an access must complete within it.
  localparam int unsigned MAX_WAITS = 4;

  logic                              rst_n;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [SYS_APB_AW-1:0]             paddr;
  logic [    DATA_W-1:0]             pwdata;
  logic [    DATA_W-1:0]             prdata;
  logic                              pready;
  logic                              pslverr;
  logic [APB_SLAVES-1:0]             slv_psel;
  logic                              slv_penable;
  logic                              slv_pwrite;
  logic [ REGION_AW-1:0]             slv_paddr;
  logic [    DATA_W-1:0]             slv_pwdata;
  logic [APB_SLAVES-1:0][DATA_W-1:0] slv_prdata;
  logic [APB_SLAVES-1:0]             slv_pready;
  logic [APB_SLAVES-1:0]             slv_pslverr;

  elver_apb_dec #(
      .REGION_PRESENT_P(PRESENT)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .apb_psel_i   (psel),
      .apb_penable_i(penable),
      .apb_pwrite_i (pwrite),
      .apb_paddr_i  (paddr),
      .apb_pwdata_i (pwdata),
      .apb_prdata_o (prdata),
      .apb_pready_o (pready),
      .apb_pslverr_o(pslverr),
      .slv_psel_o   (slv_psel),
      .slv_penable_o(slv_penable),
      .slv_pwrite_o (slv_pwrite),
      .slv_paddr_o  (slv_paddr),
      .slv_pwdata_o (slv_pwdata),
      .slv_prdata_i (slv_prdata),
      .slv_pready_i (slv_pready),
      .slv_pslverr_i(slv_pslverr)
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
    $display("FAIL tb_apb_dec: cycle %0d (%s) %s", cycle, ENV_NAME, what);
    $fatal(1, "tb_apb_dec mismatch");
  endtask

  // ------------------------------------------------------- slave models
  // Each region's slave answers from flops, as the project's slaves do, but
  // with 0 to MAX_WAITS wait states, a random PSLVERR, and random values on
  // all three response signals whenever it is not in its own access phase:
  // the decoder must pass the owner's response only.
  logic        [APB_SLAVES-1:0] slv_active;
  int unsigned                  slv_waits_left  [APB_SLAVES];
  int unsigned                  slv_waits_chosen[APB_SLAVES];
  logic        [    DATA_W-1:0] slv_answer_rdata[APB_SLAVES];
  logic                         slv_answer_err  [APB_SLAVES];
  logic                         slv_answer_write[APB_SLAVES];
  int unsigned                  slv_accesses    [APB_SLAVES];

  // What the master is doing, for the slaves' own checks.
  logic        [SYS_APB_AW-1:0] xfer_addr;
  logic                         xfer_write;
  logic        [    DATA_W-1:0] xfer_wdata;

  task automatic slave_answer(input int unsigned slave);
    slv_pready[slave]  <= 1'b1;
    slv_prdata[slave]  <= slv_answer_write[slave] ? '0 : slv_answer_rdata[slave];
    slv_pslverr[slave] <= slv_answer_err[slave];
  endtask

  task automatic slave_noise(input int unsigned slave);
    slv_pready[slave]  <= 1'($urandom);
    slv_prdata[slave]  <= $urandom;
    slv_pslverr[slave] <= 1'($urandom);
  endtask

  always @(posedge clk) begin
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      if (!rst_n) begin
        slv_active[slave] <= 1'b0;
        slave_noise(slave);
      end else if (!slv_active[slave]) begin
        if (slv_psel[slave] && !slv_penable) begin
          // Setup phase seen: the access is the master's current transfer.
          if (xfer_addr[SYS_APB_AW-1:REGION_AW] != REGION_SEL_W'(slave) || !PRESENT[slave])
            fail($sformatf("slave %0d selected for PADDR 0x%04h", slave, xfer_addr));
          if (slv_paddr != xfer_addr[REGION_AW-1:0] || slv_pwrite != xfer_write ||
              (xfer_write && slv_pwdata != xfer_wdata))
            fail($sformatf(
                 "slave %0d setup with PADDR 0x%03h PWRITE %b PWDATA 0x%08h",
                 slave,
                 slv_paddr,
                 slv_pwrite,
                 slv_pwdata
                 ));
          slv_active[slave] <= 1'b1;
          slv_accesses[slave]++;
          slv_waits_chosen[slave] = ($urandom % 2 == 0) ? 0 : 1 + $urandom % MAX_WAITS;
          slv_waits_left[slave]   = slv_waits_chosen[slave];
          slv_answer_rdata[slave] = $urandom;
          slv_answer_err[slave]   = ($urandom % 4 == 0);
          slv_answer_write[slave] = slv_pwrite;
          if (slv_waits_left[slave] == 0) begin
            slave_answer(slave);
          end else begin
            slv_pready[slave]  <= 1'b0;
            slv_prdata[slave]  <= $urandom;
            slv_pslverr[slave] <= 1'($urandom);
          end
        end else begin
          slave_noise(slave);
        end
      end else if (slv_psel[slave] && slv_penable && slv_pready[slave]) begin
        // Access complete.
        slv_active[slave] <= 1'b0;
        slave_noise(slave);
      end else begin
        if (!slv_psel[slave] || !slv_penable)
          fail($sformatf("slave %0d left its access phase before PREADY", slave));
        slv_waits_left[slave]--;
        if (slv_waits_left[slave] == 0) begin
          slave_answer(slave);
        end else begin
          slv_pready[slave]  <= 1'b0;
          slv_prdata[slave]  <= $urandom;
          slv_pslverr[slave] <= 1'($urandom);
        end
      end
    end
  end

  // ----------------------------------------------------------- reference
  // System page, section 5: PSEL of the region PADDR[15:12] selects when it
  // has a slave; the access's owner is noted on the edge that ends the setup
  // phase; the owner's PRDATA, PREADY, PSLVERR reach the master until the
  // access completes; an access that no slave takes is completed by the
  // decoder in the cycle after the setup phase with PSLVERR and PRDATA 0;
  // outside an access the response pins are 0.
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_SLAVE,
    OWNER_DECODER
  } owner_kind_e;

  owner_kind_e ref_owner_kind;
  int unsigned ref_owner_slave;
  logic        reset_seen;

  function automatic logic [APB_SLAVES-1:0] ref_psel();
    logic [REGION_SEL_W-1:0] region;
    ref_psel = '0;
    region   = paddr[SYS_APB_AW-1:REGION_AW];
    if (psel && int'(region) < APB_SLAVES && PRESENT[region]) ref_psel[region] = 1'b1;
  endfunction

  function automatic logic ref_pready();
    case (ref_owner_kind)
      OWNER_SLAVE:   ref_pready = slv_pready[ref_owner_slave];
      OWNER_DECODER: ref_pready = 1'b1;
      default:       ref_pready = 1'b0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_owner_kind <= OWNER_NONE;
      reset_seen     <= 1'b1;
    end else if (psel && !penable) begin
      if (ref_psel() != '0) begin
        ref_owner_kind  <= OWNER_SLAVE;
        ref_owner_slave <= int'(paddr[SYS_APB_AW-1:REGION_AW]);
      end else begin
        ref_owner_kind <= OWNER_DECODER;
      end
    end else if (psel && penable && ref_pready()) begin
      ref_owner_kind <= OWNER_NONE;
    end
  end

  // Checked in every cycle, after the inputs of the cycle have settled. The
  // request side is combinational and checked from time 0; the response
  // side from the first reset edge on (random initial state before it).
  task automatic check_cycle();
    logic [DATA_W-1:0] exp_prdata;
    logic              exp_pready;
    logic              exp_pslverr;
    if (slv_psel !== ref_psel())
      fail($sformatf(
           "region PSEL %b expected %b (PSEL %b PADDR 0x%04h)", slv_psel, ref_psel(), psel, paddr));
    if (slv_penable !== penable || slv_pwrite !== pwrite || slv_paddr !== paddr[REGION_AW-1:0] ||
        slv_pwdata !== pwdata)
      fail("PENABLE, PWRITE, PADDR[11:0] or PWDATA not passed to the regions");
    if (!reset_seen) return;
    exp_prdata  = '0;
    exp_pready  = 1'b0;
    exp_pslverr = 1'b0;
    if (ref_owner_kind == OWNER_SLAVE) begin
      exp_prdata  = slv_prdata[ref_owner_slave];
      exp_pready  = slv_pready[ref_owner_slave];
      exp_pslverr = slv_pslverr[ref_owner_slave];
    end else if (ref_owner_kind == OWNER_DECODER) begin
      exp_pready  = 1'b1;
      exp_pslverr = 1'b1;
    end
    if (prdata !== exp_prdata || pready !== exp_pready || pslverr !== exp_pslverr)
      fail($sformatf(
           "response PRDATA 0x%08h PREADY %b PSLVERR %b expected 0x%08h %b %b (owner %s %0d)",
           prdata,
           pready,
           pslverr,
           exp_prdata,
           exp_pready,
           exp_pslverr,
           ref_owner_kind.name(),
           ref_owner_slave
           ));
  endtask

  // -------------------------------------------------------------- master
  // The response pins come from flops only, so the values seen after a
  // falling edge hold until the next rising edge: the master keeps them as
  // the response of the cycle it drives, and acts on them a cycle later.
  logic                     last_pready;
  logic                     last_pslverr;
  logic        [DATA_W-1:0] last_prdata;

  int unsigned              done_transfers;
  int unsigned              region_transfers    [REGIONS];
  int unsigned              decoder_completions;
  int unsigned              absent_completions;
  int unsigned              slave_completions;
  int unsigned              wait_completions;
  int unsigned              error_completions;
  int unsigned              back_to_back;
  int unsigned              resets_in_setup;
  int unsigned              resets_in_access;
  int unsigned              reads;
  int unsigned              writes;

  typedef enum logic [1:0] {
    M_IDLE,
    M_SETUP,
    M_ACCESS
  } master_e;
  master_e     master_state;
  int unsigned access_cycles;
  int unsigned idle_left;

  function automatic logic [SYS_APB_AW-1:0] pick_addr();
    logic [REGION_SEL_W-1:0] region;
    // Most transfers go to regions 0 to 3, the rest past them.
    if ($urandom % 5 < 3) region = REGION_SEL_W'($urandom % APB_SLAVES);
    else region = REGION_SEL_W'(APB_SLAVES + $urandom % (REGIONS - APB_SLAVES));
    return {region, REGION_AW'($urandom)};
  endfunction

  task automatic start_transfer();
    xfer_addr    = pick_addr();
    xfer_write   = 1'($urandom);
    xfer_wdata   = $urandom;
    psel         = 1'b1;
    penable      = 1'b0;
    paddr        = xfer_addr;
    pwrite       = xfer_write;
    pwdata       = xfer_wdata;
    master_state = M_SETUP;
  endtask

  task automatic go_idle();
    psel         = 1'b0;
    penable      = 1'b0;
    // Outside a transfer the request signals carry garbage.
    paddr        = SYS_APB_AW'($urandom);
    pwrite       = 1'($urandom);
    pwdata       = $urandom;
    master_state = M_IDLE;
  endtask

  // The access completes in this cycle: judge it against what its owner
  // said it would answer, from the master's side.
  task automatic judge_completion();
    int unsigned region;
    region = int'(xfer_addr[SYS_APB_AW-1:REGION_AW]);
    region_transfers[region]++;
    if (xfer_write) writes++;
    else reads++;
    if (region < APB_SLAVES && PRESENT[region]) begin
      if (access_cycles != slv_waits_chosen[region] + 1)
        fail($sformatf(
             "region %0d access completed after %0d cycles, slave waited %0d",
             region,
             access_cycles,
             slv_waits_chosen[region]
             ));
      if (last_pslverr !== slv_answer_err[region] ||
          last_prdata !== (xfer_write ? '0 : slv_answer_rdata[region]))
        fail($sformatf(
             "region %0d answer PRDATA 0x%08h PSLVERR %b", region, last_prdata, last_pslverr));
      slave_completions++;
      if (slv_waits_chosen[region] != 0) wait_completions++;
      if (last_pslverr) error_completions++;
    end else begin
      if (access_cycles != 1 || last_pslverr !== 1'b1 || last_prdata !== '0)
        fail($sformatf(
             "PADDR 0x%04h: decoder completion after %0d cycles, PSLVERR %b",
             xfer_addr,
             access_cycles,
             last_pslverr
             ));
      decoder_completions++;
      if (region < APB_SLAVES) absent_completions++;
    end
    done_transfers++;
  endtask

  task automatic master_step();
    case (master_state)
      M_SETUP: begin
        penable       = 1'b1;
        access_cycles = 1;
        master_state  = M_ACCESS;
      end
      M_ACCESS: begin
        if (last_pready) begin
          judge_completion();
          if (done_transfers >= TRANSFERS) begin
            go_idle();
          end else if ($urandom % 2 == 0) begin
            back_to_back++;
            start_transfer();
          end else begin
            idle_left = 1 + $urandom % 3;
            go_idle();
          end
        end else begin
          access_cycles++;
          if (access_cycles > MAX_WAITS + 1) fail($sformatf("access to 0x%04h hangs", xfer_addr));
        end
      end
      default: begin
        if (idle_left > 0) begin
          idle_left--;
          go_idle();
        end else begin
          start_transfer();
        end
      end
    endcase
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    done_transfers = 0;
    foreach (region_transfers[region]) region_transfers[region] = 0;
    foreach (slv_accesses[slave]) slv_accesses[slave] = 0;
    decoder_completions = 0;
    absent_completions = 0;
    slave_completions = 0;
    wait_completions = 0;
    error_completions = 0;
    back_to_back = 0;
    resets_in_setup = 0;
    resets_in_access = 0;
    reads = 0;
    writes = 0;
    reset_seen = 1'b0;
    ref_owner_slave = 0;
    idle_left = 0;
    access_cycles = 0;
    rst_n = 1'b0;
    go_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (done_transfers < TRANSFERS) begin
      @(negedge clk);
      check_cycle();
      if (!rst_n) begin
        // Every flop of the system sees the reset: the master restarts.
        rst_n = 1'b1;
        idle_left = $urandom % 2;
        go_idle();
      end else if ($urandom % 400 == 0) begin
        // Reset in operation, often in the middle of a transfer; the
        // master's own flops reset on the same edge.
        if (master_state == M_SETUP) resets_in_setup++;
        if (master_state == M_ACCESS) resets_in_access++;
        rst_n = 1'b0;
      end else begin
        master_step();
      end
      last_pready  = pready;
      last_pslverr = pslverr;
      last_prdata  = prdata;
    end
    $display(
        "tb_apb_dec %s: %0d transfers (%0d reads, %0d writes), %0d by slaves (%0d with wait states, %0d PSLVERR), %0d by the decoder (%0d to absent regions), %0d back to back, resets in setup %0d and in access %0d",
        ENV_NAME, done_transfers, reads, writes, slave_completions, wait_completions,
        error_completions, decoder_completions, absent_completions, back_to_back, resets_in_setup,
        resets_in_access);
    // The bound checker must be attached (a missing bind fails the build).
    $display("  decoder checker attached, owner %b", dut.u_apb_dec_chk.owner_q);
    for (int unsigned region = 0; region < REGIONS; region++) begin
      if (region_transfers[region] == 0)
        fail($sformatf("no transfer completed to region %0d", region));
    end
    for (int unsigned slave = 0; slave < APB_SLAVES; slave++) begin
      if (PRESENT[slave] && slv_accesses[slave] == 0)
        fail($sformatf("slave %0d never used", slave));
    end
    if (reads == 0 || writes == 0 || wait_completions == 0 || error_completions == 0 ||
        back_to_back == 0 || resets_in_setup == 0 || resets_in_access == 0 ||
        (PRESENT != '1 && absent_completions == 0))
      fail("a required case was never exercised");
    done = 1'b1;
  end

endmodule

module tb_apb_dec;
  logic clk;
  logic done_all;
  logic done_absent;

  tb_unit_shell #(
      .NAME("tb_apb_dec"),
      .WATCHDOG_CYCLES(400000)
  ) u_shell (
      .clk(clk),
      .done_a(done_all),
      .done_b(done_absent)
  );

  // Every region with a slave, as the system top attaches them.
  tb_apb_dec_env #(
      .PRESENT (4'b1111),
      .ENV_NAME("regions 0 to 3 present"),
      .SEED    (51)
  ) env_all (
      .clk (clk),
      .done(done_all)
  );

  // Regions 0 and 2 without a slave: their accesses belong to the decoder.
  tb_apb_dec_env #(
      .PRESENT (4'b1010),
      .ENV_NAME("regions 1 and 3 present"),
      .SEED    (52)
  ) env_absent (
      .clk (clk),
      .done(done_absent)
  );

endmodule
