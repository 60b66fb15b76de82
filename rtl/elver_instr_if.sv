// Instruction stream from the fetch unit (D stage) to exec (X stage).
interface elver_instr_if;
  import elver_pkg::*;
  // D holds a predecoded word. While running, valid must be high in every
  // cycle in which exec issues (no fetch bubble).
  logic   valid;
  instr_t instr;
  // Exec consumes the D word in this cycle; it enters X on the next edge.
  logic   issue;
  // Exec stops (HALT, error, ABORT) in this cycle: the fetch unit drops
  // everything and restarts its idle prefetch at PC 0 on the next edge, so
  // that D is valid again one cycle after that edge.
  logic   flush;

  modport fetch(output valid, output instr, input issue, input flush);

  modport exec(input valid, input instr, output issue, output flush);
endinterface
