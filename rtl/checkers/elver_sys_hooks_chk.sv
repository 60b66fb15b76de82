// System-top hook checker, from the specification, section 17: a memory
// test's test mode never rises on the edge after a cycle with seq_busy_o high,
// and no memory test runs while the sequencer is busy. Bound into
// elver_sys_top, where the BIST meets the core.
module elver_sys_hooks_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic seq_busy,
    input logic prog_test_mode,
    input logic cap_test_mode
);

  logic mem_test;
  assign mem_test = prog_test_mode || cap_test_mode;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A test mode rising on the edge after a busy cycle would run a memory test
  // under a program that has started.
  a_sys_test_mode_after_busy :
  assert property ((seq_busy && !prog_test_mode) |=> !prog_test_mode)
  else $error("program memory test mode rose on the edge after a cycle with seq_busy_o high");

  a_sys_cap_test_mode_after_busy :
  assert property ((seq_busy && !cap_test_mode) |=> !cap_test_mode)
  else $error("capture memory test mode rose on the edge after a cycle with seq_busy_o high");

  a_sys_no_busy_in_test :
  assert property (!(seq_busy && mem_test))
  else $error("seq_busy_o high under memory test");

  c_sys_mem_test :
  cover property (mem_test);

endmodule
