// Clock, completion and cycle watchdog shared by the unit benches that run
// two environments side by side: PASS when both are done, FAIL on the
// watchdog.
module tb_unit_shell #(
    parameter string NAME = "tb_unit",
    parameter int unsigned WATCHDOG_CYCLES = 400000
) (
    output logic clk,
    input  logic done_a,
    input  logic done_b
);
  // 49.152 MHz core clock, 20.346 ns period at 1 ps resolution.
  localparam int unsigned CLK_HALF_PS = 10173;

  initial clk = 1'b0;
  always #(CLK_HALF_PS) clk = ~clk;

  initial begin
    fork
      begin
        // The environments clear their done flags at time 0.
        @(posedge clk);
        wait (done_a === 1'b1 && done_b === 1'b1);
        $display("PASS %s", NAME);
        $finish;
      end
      begin
        repeat (WATCHDOG_CYCLES) @(posedge clk);
        $display("FAIL %s: watchdog after %0d cycles", NAME, WATCHDOG_CYCLES);
        $fatal(1, "%s hung", NAME);
      end
    join_any
  end

endmodule
