// Time base outputs and the host's atomic load.
interface elver_time_if;
  import elver_pkg::*;
  logic [COARSE_W-1:0] coarse;
  logic [  FINE_W-1:0] fine;
  logic [ PRESC_W-1:0] presc;
  // One-cycle load in LOAD_TIME's last byte cycle; applied on the next edge
  // with the prescaler restarted at 0.
  logic                load;
  logic [COARSE_W-1:0] load_coarse;
  logic [  FINE_W-1:0] load_fine;
  // The time-load port's load (not the host's) took effect on the edge that
  // began this cycle: exec flags a WAIT_TIME that it jumps past as LATE.
  logic                port_loaded;

  modport src(
      output coarse,
      output fine,
      output presc,
      output port_loaded,
      input load,
      input load_coarse,
      input load_fine
  );

  modport host(
      input coarse,
      input fine,
      input presc,
      output load,
      output load_coarse,
      output load_fine
  );

  modport user(input coarse, input fine, input presc, input port_loaded);
endinterface
