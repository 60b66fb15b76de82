// Time-load port of the core's time base for a companion block (time sync):
// a one-cycle load request with its value, and the time base's registers.
interface elver_tload_if;
  import elver_pkg::*;
  // Companion to core. load is a one-cycle request; the time base applies it
  // on the next edge (coarse and fine take the value, the prescaler restarts
  // at 0) unless a host LOAD_TIME acts in the same cycle (specification,
  // section 11).
  logic                load;
  logic [COARSE_W-1:0] load_coarse;
  logic [  FINE_W-1:0] load_fine;
  // Core to companion: the time base's registers in this cycle, and a host
  // LOAD_TIME acting in this cycle (applied on the next edge; a companion
  // load of the same cycle is lost).
  logic [COARSE_W-1:0] coarse;
  logic [  FINE_W-1:0] fine;
  logic [ PRESC_W-1:0] presc;
  logic                host_load;

  modport ctrl(
      output load,
      output load_coarse,
      output load_fine,
      input coarse,
      input fine,
      input presc,
      input host_load
  );

  modport tbase(
      input load,
      input load_coarse,
      input load_fine,
      output coarse,
      output fine,
      output presc,
      output host_load
  );
endinterface
