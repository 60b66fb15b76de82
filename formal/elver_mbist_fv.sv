// Formal harness of the memory BIST: with every input free (APB, JTAG start,
// sequencer running, the memories' read data), the controller drives no
// memory port outside test mode and never reads the address it writes on
// the same edge, in every state reachable from reset.
module elver_mbist_fv
  import elver_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   seq_running_i,
    input logic                   apb_psel_i,
    input logic                   apb_penable_i,
    input logic                   apb_pwrite_i,
    input logic [           11:0] apb_paddr_i,
    input logic [           31:0] apb_pwdata_i,
    input logic                   bist_start_i,
    input logic [PROG_PHYS_W-1:0] prog_rdata_i,
    input logic [ CAP_PHYS_W-1:0] cap_rdata_i
);

  localparam int unsigned AW = PROG_AW;

  logic [           31:0] apb_prdata_o;
  logic                   apb_pready_o;
  logic                   apb_pslverr_o;
  logic [           31:0] bist_result_o;
  logic                   irq_o;
  logic                   prog_test_mode_o;
  logic                   prog_we_o;
  logic [         AW-1:0] prog_waddr_o;
  logic [PROG_PHYS_W-1:0] prog_wdata_o;
  logic [         AW-1:0] prog_raddr_o;
  logic                   cap_test_mode_o;
  logic                   cap_we_o;
  logic [         AW-1:0] cap_waddr_o;
  logic [ CAP_PHYS_W-1:0] cap_wdata_o;
  logic [         AW-1:0] cap_raddr_o;

  elver_mbist_top u_mbist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_running_i   (seq_running_i),
      .apb_psel_i      (apb_psel_i),
      .apb_penable_i   (apb_penable_i),
      .apb_pwrite_i    (apb_pwrite_i),
      .apb_paddr_i     (apb_paddr_i),
      .apb_pwdata_i    (apb_pwdata_i),
      .apb_prdata_o    (apb_prdata_o),
      .apb_pready_o    (apb_pready_o),
      .apb_pslverr_o   (apb_pslverr_o),
      .bist_start_i    (bist_start_i),
      .bist_result_o   (bist_result_o),
      .irq_o           (irq_o),
      .prog_test_mode_o(prog_test_mode_o),
      .prog_we_o       (prog_we_o),
      .prog_waddr_o    (prog_waddr_o),
      .prog_wdata_o    (prog_wdata_o),
      .prog_raddr_o    (prog_raddr_o),
      .prog_rdata_i    (prog_rdata_i),
      .cap_test_mode_o (cap_test_mode_o),
      .cap_we_o        (cap_we_o),
      .cap_waddr_o     (cap_waddr_o),
      .cap_wdata_o     (cap_wdata_o),
      .cap_raddr_o     (cap_raddr_o),
      .cap_rdata_i     (cap_rdata_i)
  );

  // Outputs that the properties do not read; the instance stays complete.
  logic unused_outputs;
  assign unused_outputs = ^{apb_prdata_o, apb_pready_o, apb_pslverr_o, bist_result_o, irq_o};

  // The solver's first state is arbitrary; the first cycle is a reset cycle.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // A test ran: test mode was high at some time (cover task); kept
  // through a reset, which ends a test.
  /* verilator lint_off PROCASSINIT */
  logic tested_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    if (prog_test_mode_o || cap_test_mode_o) begin
      tested_q <= 1'b1;
    end
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      // No memory port driven outside test mode (memory BIST page,
      // section 2; sequencer specification, section 17).
      a_prog_quiet_idle :
      assert (prog_test_mode_o || (!prog_we_o && prog_waddr_o == '0 && prog_wdata_o == '0
          && prog_raddr_o == '0));
      a_cap_quiet_idle :
      assert (cap_test_mode_o || (!cap_we_o && cap_waddr_o == '0 && cap_wdata_o == '0
          && cap_raddr_o == '0));
      // Never a read of the address written on the same edge (sequencer
      // specification, section 15).
      a_prog_no_same_edge :
      assert (!(prog_test_mode_o && prog_we_o) || prog_raddr_o != prog_waddr_o);
      a_cap_no_same_edge : assert (!(cap_test_mode_o && cap_we_o) || cap_raddr_o != cap_waddr_o);
      // Reachability: a test on both memories, a write in it, a read of
      // element M1 (address 1, the first read after the 64 writes of M0),
      // and test mode left again after a test (a reset ends it).
      c_both_test_mode : cover (prog_test_mode_o && cap_test_mode_o);
      c_test_write : cover (prog_test_mode_o && prog_we_o);
      c_test_read : cover (prog_test_mode_o && !prog_we_o && prog_raddr_o != '0);
      c_test_left : cover (tested_q && !prog_test_mode_o && !cap_test_mode_o);
    end
  end

endmodule
