// RAM wrapper checker: records that the read data of this cycle comes from a
// read of the address written on the same edge, which the SRAM macros leave
// undefined, on whichever port owns the memory (functional, or test while test
// mode is high); the users' checkers assert that such a word is never used.
module elver_ram_1r1w_chk #(
    parameter int unsigned AW = 6
) (
    input logic          clk_i,
    input logic          we_i,
    input logic [AW-1:0] waddr_i,
    input logic [AW-1:0] raddr_i,
    input logic          test_mode_i,
    input logic          test_we_i,
    input logic [AW-1:0] test_waddr_i,
    input logic [AW-1:0] test_raddr_i,
    // what the wrapper presents to its array or macros
    input logic          array_we,
    input logic [AW-1:0] array_waddr,
    input logic [AW-1:0] array_raddr
);

  // Port ownership of the specification, section 17 (memory test port): in a
  // cycle with test mode high the test port's write enable and addresses
  // reach the memory, otherwise the functional ones.
  logic          owner_we;
  logic [AW-1:0] owner_waddr;
  logic [AW-1:0] owner_raddr;
  assign owner_we    = test_mode_i ? test_we_i : we_i;
  assign owner_waddr = test_mode_i ? test_waddr_i : waddr_i;
  assign owner_raddr = test_mode_i ? test_raddr_i : raddr_i;

  // The wrapper has no reset; its users' checkers ignore this flag while
  // their own reset holds.
  logic conflict_q;
  always_ff @(posedge clk_i) begin
    conflict_q <= owner_we && (owner_waddr == owner_raddr);
  end

  default clocking @(posedge clk_i);
  endclocking

  // The test mode comes from a controller flop that is reset; before its
  // first reset it is unknown, and so is the selection.
  a_ram_port_select :
  assert property (!$isunknown(
      test_mode_i
  ) |-> ((array_we == owner_we) && (!owner_we || (array_waddr == owner_waddr)) &&
         (array_raddr == owner_raddr)))
  else
    $error(
        "RAM array port we %b waddr %0d raddr %0d, owner port (test mode %b) we %b waddr %0d raddr %0d",
        array_we,
        array_waddr,
        array_raddr,
        test_mode_i,
        owner_we,
        owner_waddr,
        owner_raddr
    );

  // A memory test controller never reads the address it writes on the same
  // edge (specification, section 17).
  a_ram_test_no_conflict :
  assert property ((test_mode_i === 1'b1) |-> !(test_we_i && (test_waddr_i == test_raddr_i)))
  else $error("memory test port writes and reads address %0d on the same edge", test_waddr_i);

  c_conflict_read :
  cover property (conflict_q);

  c_test_mode_write :
  cover property (test_mode_i && test_we_i);

endmodule
