// Drain engine: control unit to AHB master. A transaction is started with
// its address, beat count and mode; the master reads each beat's word from
// the burst buffer one cycle ahead and reports completion or ERROR.
interface elver_drain_xfer_if;
  import elver_drain_pkg::*;
  logic               start;  // one cycle; the master is idle
  logic [ WORD_W-1:0] start_addr;
  logic [BEATS_W-1:0] beats;  // 2 .. 16
  logic               singles;  // SINGLE transfers, else an INCR16 burst
  // Beat whose word the master needs in the next cycle; beat_data carries
  // it from the next cycle on (synchronous buffer read).
  logic [ BEAT_W-1:0] rd_beat;
  logic [ WORD_W-1:0] beat_data;
  // Both are high in the cycle before the edge that ends the data phase.
  logic               done;  // last beat ended OKAY
  logic               fail;  // a beat ended ERROR
  logic [ WORD_W-1:0] fail_addr;

  modport ctrl(
      output start,
      output start_addr,
      output beats,
      output singles,
      input rd_beat,
      output beat_data,
      input done,
      input fail,
      input fail_addr
  );

  modport master(
      input start,
      input start_addr,
      input beats,
      input singles,
      output rd_beat,
      input beat_data,
      output done,
      output fail,
      output fail_addr
  );
endinterface
