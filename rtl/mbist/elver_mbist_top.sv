// March memory BIST, flat ports for use alone: APB slave, JTAG start and
// result, interrupt, and the program and capture memory test ports. Wiring
// only.
module elver_mbist_top
  import elver_mbist_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // sequencer busy: running or starting a program in this cycle (the
    // core's seq_busy_o in the system top)
    input  logic                seq_running_i,
    // APB slave
    input  logic                apb_psel_i,
    input  logic                apb_penable_i,
    input  logic                apb_pwrite_i,
    input  logic [  APB_AW-1:0] apb_paddr_i,
    input  logic [  WORD_W-1:0] apb_pwdata_i,
    output logic [  WORD_W-1:0] apb_prdata_o,
    output logic                apb_pready_o,
    output logic                apb_pslverr_o,
    // JTAG TAP: start pulse in, result vector out
    input  logic                bist_start_i,
    output logic [RESULT_W-1:0] bist_result_o,
    // interrupt
    output logic                irq_o,
    // program memory test port
    output logic                prog_test_mode_o,
    output logic                prog_we_o,
    output logic [  MEM_AW-1:0] prog_waddr_o,
    output logic [  PROG_W-1:0] prog_wdata_o,
    output logic [  MEM_AW-1:0] prog_raddr_o,
    input  logic [  PROG_W-1:0] prog_rdata_i,
    // capture memory test port
    output logic                cap_test_mode_o,
    output logic                cap_we_o,
    output logic [  MEM_AW-1:0] cap_waddr_o,
    output logic [   CAP_W-1:0] cap_wdata_o,
    output logic [  MEM_AW-1:0] cap_raddr_o,
    input  logic [   CAP_W-1:0] cap_rdata_i
);

  elver_mbist_cfg_if cfg_bus ();
  elver_mtest_if #(
      .AW(MEM_AW),
      .DW(PROG_W)
  ) mtest_prog ();
  elver_mtest_if #(
      .AW(MEM_AW),
      .DW(CAP_W)
  ) mtest_cap ();

  elver_mbist_regs u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg          (cfg_bus.regs),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o        (irq_o),
      .bist_result_o(bist_result_o)
  );

  elver_mbist_ctrl u_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg          (cfg_bus.ctrl),
      .seq_running_i(seq_running_i),
      .bist_start_i (bist_start_i),
      .mt_prog      (mtest_prog.ctrl),
      .mt_cap       (mtest_cap.ctrl)
  );

  assign prog_test_mode_o = mtest_prog.test_mode;
  assign prog_we_o = mtest_prog.we;
  assign prog_waddr_o = mtest_prog.waddr;
  assign prog_wdata_o = mtest_prog.wdata;
  assign prog_raddr_o = mtest_prog.raddr;
  assign mtest_prog.rdata = prog_rdata_i;
  assign cap_test_mode_o = mtest_cap.test_mode;
  assign cap_we_o = mtest_cap.we;
  assign cap_waddr_o = mtest_cap.waddr;
  assign cap_wdata_o = mtest_cap.wdata;
  assign cap_raddr_o = mtest_cap.raddr;
  assign mtest_cap.rdata = cap_rdata_i;

endmodule
