// RAM wrapper checker: records that the read data of this cycle comes from a
// read of the address written on the same edge, which the SRAM macros leave
// undefined. The users' checkers assert that such a word is never used.
module elver_ram_1r1w_chk #(
    parameter int unsigned AW = 6
) (
    input logic          clk_i,
    input logic          we_i,
    input logic [AW-1:0] waddr_i,
    input logic [AW-1:0] raddr_i
);

  // The wrapper has no reset; its users' checkers ignore this flag while
  // their own reset holds.
  logic conflict_q;
  always_ff @(posedge clk_i) begin
    conflict_q <= we_i && (waddr_i == raddr_i);
  end

  c_conflict_read :
  cover property (@(posedge clk_i) conflict_q);

endmodule
