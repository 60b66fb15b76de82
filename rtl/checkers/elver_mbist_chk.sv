// Memory BIST checker, on the flat ports of elver_mbist_top: the test ports
// are quiet outside test mode, never read the address written on the same
// edge, follow the operation encoding of the memory BIST page (section 6),
// run in lockstep, and enter test mode only on an accepted start.
module elver_mbist_chk #(
    parameter int unsigned AW = 6,
    parameter int unsigned PROG_W = 32,
    parameter int unsigned CAP_W = 44
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              seq_running_i,
    input logic              apb_psel_i,
    input logic              apb_penable_i,
    input logic              apb_pwrite_i,
    input logic [      11:0] apb_paddr_i,
    input logic [      31:0] apb_pwdata_i,
    input logic              bist_start_i,
    input logic              prog_test_mode_o,
    input logic              prog_we_o,
    input logic [    AW-1:0] prog_waddr_o,
    input logic [PROG_W-1:0] prog_wdata_o,
    input logic [    AW-1:0] prog_raddr_o,
    input logic              cap_test_mode_o,
    input logic              cap_we_o,
    input logic [    AW-1:0] cap_waddr_o,
    input logic [ CAP_W-1:0] cap_wdata_o,
    input logic [    AW-1:0] cap_raddr_o
);

  localparam logic [9:0] CTRL_WORD = 10'h000;
  localparam int unsigned CTRL_START_BIT = 0;

  logic test_mode;
  logic start_req;
  logic start_ok_q;

  assign test_mode = prog_test_mode_o || cap_test_mode_o;
  // A start request of this cycle: the access phase of a CTRL write with
  // START, or the JTAG pulse (memory BIST page, section 7).
  assign start_req = (apb_psel_i && apb_penable_i && apb_pwrite_i
      && apb_paddr_i[11:2] == CTRL_WORD && apb_pwdata_i[CTRL_START_BIT]) || bist_start_i;

  always_ff @(posedge clk_i) begin
    start_ok_q <= rst_ni && start_req && !seq_running_i && !test_mode;
  end

  default clocking @(posedge clk_i);
  endclocking

  // The ports are flops: before the first reset edge they hold anything.
  default disable iff (!rst_ni);

  // Outside test mode a port drives nothing: the memory keeps its
  // functional timing (sequencer specification, section 17).
  a_prog_quiet_idle :
  assert property (
      !prog_test_mode_o |-> (!prog_we_o && prog_waddr_o == '0 && prog_wdata_o == '0
          && prog_raddr_o == '0))
  else $error("program memory test port driven outside test mode");

  a_cap_quiet_idle :
  assert property (
      !cap_test_mode_o |-> (!cap_we_o && cap_waddr_o == '0 && cap_wdata_o == '0
          && cap_raddr_o == '0))
  else $error("capture memory test port driven outside test mode");

  // The macros leave a read of the address written on the same edge
  // undefined (sequencer specification, section 15).
  a_prog_no_same_edge :
  assert property ((prog_test_mode_o && prog_we_o) |-> prog_raddr_o != prog_waddr_o)
  else $error("program memory read and written at one address on one edge");

  a_cap_no_same_edge :
  assert property ((cap_test_mode_o && cap_we_o) |-> cap_raddr_o != cap_waddr_o)
  else $error("capture memory read and written at one address on one edge");

  // Operation encoding: a write reads the inverse address, a read writes
  // nothing (memory BIST page, section 6).
  a_prog_write_raddr :
  assert property ((prog_test_mode_o && prog_we_o) |-> prog_raddr_o == ~prog_waddr_o)
  else $error("program memory write cycle without the inverse read address");

  a_cap_write_raddr :
  assert property ((cap_test_mode_o && cap_we_o) |-> cap_raddr_o == ~cap_waddr_o)
  else $error("capture memory write cycle without the inverse read address");

  a_prog_read_quiet :
  assert property ((prog_test_mode_o && !prog_we_o) |-> (prog_waddr_o == '0 && prog_wdata_o == '0))
  else $error("program memory read cycle with a write address or data");

  a_cap_read_quiet :
  assert property ((cap_test_mode_o && !cap_we_o) |-> (cap_waddr_o == '0 && cap_wdata_o == '0))
  else $error("capture memory read cycle with a write address or data");

  // Both memories in lockstep: one operation at one address (section 5).
  a_lockstep :
  assert property (
      (prog_test_mode_o && cap_test_mode_o) |-> (prog_we_o == cap_we_o
          && prog_waddr_o == cap_waddr_o && prog_raddr_o == cap_raddr_o))
  else $error("the two memories not in lockstep");

  // Test mode rises only on the edge after an accepted start: never while
  // the sequencer runs (section 7).
  a_test_mode_on_start :
  assert property ((test_mode && !$past(test_mode)) |-> start_ok_q)
  else $error("test mode entered without an accepted start");

  // Reset ends a test at once.
  a_reset_ends_test :
  assert property (disable iff (1'b0) !rst_ni |=> !test_mode)
  else $error("test mode after a reset edge");

  // Test mode comes from a flop: it keeps between edges the value it took
  // at the last rising edge. Looked at just after each edge; a
  // combinational path from an input would show after the falling edge,
  // where the benches move their inputs.
  logic test_mode_at_rise;
  always @(posedge clk_i) begin
    #1;
    test_mode_at_rise = test_mode;
  end
  always @(negedge clk_i) begin
    #1;
    a_test_mode_flop :
    assert (!rst_ni || test_mode == test_mode_at_rise)
    else $error("test mode changed between clock edges");
  end

endmodule
