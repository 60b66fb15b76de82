// Memory test port of one elver_ram_1r1w, from a memory test controller down
// to the wrapper: test mode selects the port, which then owns the write enable,
// both addresses and the write data at the memory's physical width.
interface elver_mtest_if #(
    parameter int unsigned AW = 6,
    parameter int unsigned DW = 32
);
  // Level from a flop of the controller. While high the functional ports of
  // the memory are ignored and its owner unit keeps the rules of the
  // specification, section 17 (memory test port).
  logic          test_mode;
  logic          we;
  logic [AW-1:0] waddr;
  logic [DW-1:0] wdata;
  logic [AW-1:0] raddr;
  // Physical word at raddr of the previous cycle (one-cycle read, as the
  // functional port); undefined when that edge also wrote the same address.
  logic [DW-1:0] rdata;

  modport ctrl(output test_mode, output we, output waddr, output wdata, output raddr, input rdata);

  modport ram(input test_mode, input we, input waddr, input wdata, input raddr, output rdata);
endinterface
