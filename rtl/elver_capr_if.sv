// Capture FIFO read side: first-word-fall-through head with speculative
// take, commit and rewind. Used by the host streamer and by a drain engine,
// through the capture read owner switch of the core.
interface elver_capr_if;
  import elver_pkg::*;
  localparam int unsigned LEVEL_W = $clog2(CAP_DEPTH) + 1;
  // Same-cycle rules: a take without head_valid and a commit without a taken
  // record are ignored; rewind wins over a take; clear_fifo wins over all.
  // head_record reads zero while head_valid is low.
  logic               head_valid;
  logic [  REC_W-1:0] head_record;  // VALID and DROPPED flags included
  logic               take;  // only when head_valid
  logic               commit;  // oldest taken record leaves the FIFO
  logic               rewind;  // read pointer back to the oldest uncommitted
  logic               clear_fifo;
  logic               clear_flags;  // OVERFLOW and dropped count
  logic [LEVEL_W-1:0] level;  // committed occupancy
  logic               overflow;  // sticky
  logic [COUNT_W-1:0] dropped_count;  // saturating
  logic               pending;  // a taken record is not yet committed
  logic               flush;  // clear_fifo or memory test now: taken records go

  modport fifo(
      output head_valid,
      output head_record,
      input take,
      input commit,
      input rewind,
      input clear_fifo,
      input clear_flags,
      output level,
      output overflow,
      output dropped_count,
      output pending,
      output flush
  );

  modport reader(
      input head_valid,
      input head_record,
      output take,
      output commit,
      output rewind,
      output clear_fifo,
      output clear_flags,
      input level,
      input overflow,
      input dropped_count,
      input pending,
      input flush
  );
endinterface
