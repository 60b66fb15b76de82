// Unit bench for elver_timebase: prescaler, fine and coarse are compared each
// cycle with a reference written from the elver-seq specification, "Time
// base".
module tb_timebase_env
  import elver_pkg::*;
#(
    parameter int unsigned DIV = 750,
    parameter int unsigned SEED = 1,
    // Cycles run from reset without a load, so that the free-running fine
    // counter can reach its own wrap.
    parameter int unsigned FREE_CYCLES = 1000,
    parameter int unsigned RUN_CYCLES = 200000
) (
    input  logic clk,
    output logic done
);

  elver_time_if time_bus ();
  elver_tload_if tload_bus ();
  logic rst_n;

  // No time-load port load in this bench.
  assign tload_bus.load = 1'b0;
  assign tload_bus.load_coarse = '0;
  assign tload_bus.load_fine = '0;

  elver_timebase #(
      .FINE_DIV_P(DIV)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .tbase (time_bus.src),
      .tload (tload_bus.tbase)
  );

  // ------------------------------------------------------------ reference
  logic [COARSE_W-1:0] ref_coarse;
  logic [  FINE_W-1:0] ref_fine;
  logic [ PRESC_W-1:0] ref_presc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_coarse <= '0;
      ref_fine   <= '0;
      ref_presc  <= '0;
    end else if (time_bus.load) begin
      // The load wins over a tick due on the same edge.
      ref_coarse <= time_bus.load_coarse;
      ref_fine   <= time_bus.load_fine;
      ref_presc  <= '0;
    end else if (ref_presc == PRESC_W'(DIV - 1)) begin
      ref_presc <= '0;
      ref_fine  <= ref_fine + 1'b1;
      if (ref_fine == '1) ref_coarse <= ref_coarse + 1'b1;
    end else begin
      ref_presc <= ref_presc + 1'b1;
    end
  end

  // -------------------------------------------------------------- checks
  int unsigned cycle;
  int unsigned loads;
  int unsigned loads_on_tick;
  int unsigned fine_wraps;
  int unsigned coarse_wraps;
  int unsigned free_running_wraps;
  int unsigned last_load_cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
    end
  end

  task automatic check(input string signal_name, input logic [31:0] got,
                       input logic [31:0] expected);
    if (got !== expected) begin
      $display("FAIL tb_timebase: cycle %0d (FINE_DIV %0d) %s expected 0x%0h got 0x%0h", cycle,
               DIV, signal_name, expected, got);
      $fatal(1, "tb_timebase mismatch");
    end
  endtask

  logic [FINE_W-1:0] last_fine;
  logic [COARSE_W-1:0] last_coarse;
  logic last_was_load;

  task automatic check_outputs();
    check("presc", 32'(time_bus.presc), 32'(ref_presc));
    check("fine", 32'(time_bus.fine), 32'(ref_fine));
    check("coarse", time_bus.coarse, ref_coarse);
    if (!last_was_load && last_fine == '1 && ref_fine == '0) begin
      fine_wraps++;
      if (last_coarse == '1 && ref_coarse == '0) coarse_wraps++;
    end
    last_fine   = ref_fine;
    last_coarse = ref_coarse;
  endtask

  // ------------------------------------------------------------ stimulus
  task automatic drive_load();
    time_bus.load   = 1'b1;
    last_load_cycle = cycle;
    loads++;
    if (ref_presc == PRESC_W'(DIV - 1)) loads_on_tick++;
    case ($urandom % 4)
      // Just before a fine wrap, with the coarse counter about to wrap too.
      0: begin
        time_bus.load_coarse = $urandom % 2 == 0 ? '1 : $urandom;
        time_bus.load_fine   = 16'hFFFF - FINE_W'($urandom % 3);
      end
      1: begin
        time_bus.load_coarse = $urandom;
        time_bus.load_fine   = 16'hFFFF;
      end
      default: begin
        time_bus.load_coarse = $urandom;
        time_bus.load_fine   = FINE_W'($urandom);
      end
    endcase
  endtask

  initial begin
    void'($urandom(SEED));
    done = 1'b0;
    rst_n = 1'b0;
    time_bus.load = 1'b0;
    time_bus.load_coarse = '0;
    time_bus.load_fine = '0;
    loads = 0;
    loads_on_tick = 0;
    fine_wraps = 0;
    coarse_wraps = 0;
    free_running_wraps = 0;
    last_load_cycle = 0;
    last_was_load = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_fine = '0;
    last_coarse = '0;
    while (cycle < RUN_CYCLES) begin
      @(negedge clk);
      check_outputs();
      last_was_load = time_bus.load;
      time_bus.load = 1'b0;
      // The load operands carry garbage outside a load cycle.
      time_bus.load_coarse = $urandom;
      time_bus.load_fine = FINE_W'($urandom);
      rst_n = 1'b1;
      if (cycle == FREE_CYCLES) free_running_wraps = fine_wraps;
      // A load lands on a due tick often, and at random otherwise; the
      // host needs six bytes of 32 cycles per load, so loads are far apart.
      if (cycle > FREE_CYCLES && cycle > last_load_cycle + 200) begin
        if (ref_presc == PRESC_W'(DIV - 1) && $urandom % 3 == 0) drive_load();
        else if ($urandom % (4 * DIV + 200) == 0) drive_load();
        else if ($urandom % 100000 == 0) rst_n = 1'b0;
      end
    end
    $display(
        "tb_timebase FINE_DIV %0d: %0d cycles, %0d loads (%0d on a due tick), %0d fine wraps, %0d coarse wraps",
        DIV, cycle, loads, loads_on_tick, fine_wraps, coarse_wraps);
    if (FREE_CYCLES > 65536 * DIV)
      $display("  %0d fine wrap(s) from reset before any load", free_running_wraps);
    if (loads == 0 || loads_on_tick == 0 || fine_wraps == 0 || coarse_wraps == 0 ||
        (FREE_CYCLES > 65536 * DIV && free_running_wraps == 0)) begin
      $display("FAIL tb_timebase: a required case was never exercised (FINE_DIV %0d)", DIV);
      $fatal(1, "tb_timebase coverage");
    end
    done = 1'b1;
  end

endmodule

module tb_timebase;
  logic clk;
  logic done_default;
  logic done_fast;

  tb_unit_shell #(
      .NAME("tb_timebase"),
      .WATCHDOG_CYCLES(600000)
  ) u_shell (
      .clk(clk),
      .done_a(done_default),
      .done_b(done_fast)
  );

  tb_timebase_env #(
      .DIV (750),
      .SEED(31)
  ) env_default (
      .clk (clk),
      .done(done_default)
  );

  // FINE_DIV 3 reaches the free-running fine wrap from reset (65,536 ticks)
  // within the run.
  tb_timebase_env #(
      .DIV(3),
      .SEED(32),
      .FREE_CYCLES(200000),
      .RUN_CYCLES(400000)
  ) env_fast (
      .clk (clk),
      .done(done_fast)
  );

endmodule
