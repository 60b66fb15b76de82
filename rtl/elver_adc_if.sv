// Exec to ADC port. Requests are made in the cycle before the issue edge;
// the ADC port's output flops take them on the issue edge.
interface elver_adc_if;
  import elver_pkg::*;
  logic                sel_req;
  logic [   SRC_W-1:0] sel_src;
  logic                sample_req;
  // Go to the safe state on the next edge: all OEs high, sample clock low,
  // capture cancelled, source none.
  logic                safe;
  // Current source, updated on SEL's issue edge (SRC_NONE after a stop).
  logic [   SRC_W-1:0] cur_src;
  // High in cycle E + CONV_CYCLES of a SAMPLE, the cycle in which
  // sample_data first holds the bus registered on edge E + CONV_CYCLES.
  logic                sample_valid;
  logic [SAMPLE_W-1:0] sample_data;

  modport ctrl(
      output sel_req,
      output sel_src,
      output sample_req,
      output safe,
      input cur_src,
      input sample_valid,
      input sample_data
  );

  modport port(
      input sel_req,
      input sel_src,
      input sample_req,
      input safe,
      output cur_src,
      output sample_valid,
      output sample_data
  );
endinterface
