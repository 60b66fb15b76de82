// Capture push from exec, the FIFO's only writer. At most one push a cycle.
interface elver_push_if;
  import elver_pkg::*;
  logic                 push;
  // The coarse record of a TSTAMP pair; its fine record is pushed in the
  // next cycle with pair_second. The FIFO accepts or drops both together.
  logic                 pair_first;
  logic                 pair_second;
  logic [    TAG_W-1:0] tag;
  logic [PAYLOAD_W-1:0] payload;

  modport src(output push, output pair_first, output pair_second, output tag, output payload);

  modport sink(input push, input pair_first, input pair_second, input tag, input payload);
endinterface
