// Run control and run-scoped status between the host controller and exec.
interface elver_ctrl_if;
  import elver_pkg::*;
  // Host to core, one-cycle pulses in the byte cycle of the command.
  logic                 run;  // only when run_ok
  logic                 abort;
  logic                 clear_flags;
  // Core to host, all registers.
  // Not RUNNING, not the cycle after a stop edge, not under memory test nor
  // in the two cycles after it.
  logic                 run_ok;
  // Either memory is under memory test (from the test controller's flops):
  // RUN, WRITE_WORD and READ_WORD are refused with BUSY.
  logic                 mem_test;
  state_e               state;
  err_e                 err_code;
  logic   [   PC_W-1:0] err_pc;
  logic                 fail_flag;
  logic                 late_flag;
  logic                 trig_timeout_flag;
  logic   [COUNT_W-1:0] fail_count;
  logic                 first_fail_valid;
  logic   [PROG_AW-1:0] first_fail_pc;

  modport host(
      output run,
      output abort,
      output clear_flags,
      input run_ok,
      input mem_test,
      input state,
      input err_code,
      input err_pc,
      input fail_flag,
      input late_flag,
      input trig_timeout_flag,
      input fail_count,
      input first_fail_valid,
      input first_fail_pc
  );

  modport core(
      input run,
      input abort,
      input clear_flags,
      output run_ok,
      output mem_test,
      output state,
      output err_code,
      output err_pc,
      output fail_flag,
      output late_flag,
      output trig_timeout_flag,
      output fail_count,
      output first_fail_valid,
      output first_fail_pc
  );
endinterface
