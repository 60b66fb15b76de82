// Execute stage (X): issues the predecoded D word, holds every instruction
// for its fixed cycle count, and owns the run state, the run-scoped flags and
// counters, CAL_EN, the error halt, the safe-state request (ABORT and the
// external stop request) and the only capture FIFO push.
module elver_seq_exec
  import elver_pkg::*;
#(
    parameter int unsigned CONV_CYCLES_P = CONV_CYCLES,
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV
) (
    input logic clk_i,
    input logic rst_ni,
    input logic trig_i,
    // external stop request of a companion block, acting as ABORT
    input logic ext_stop_i,
    // either memory is under memory test: RUN is refused
    input logic mem_test_i,
    elver_instr_if.exec instr,
    elver_ctrl_if.core ctrl,
    elver_adc_if.ctrl adc,
    elver_dac_if.ctrl dac,
    elver_time_if.user tbase,
    elver_push_if.src push,
    output logic running_o,
    output logic error_o,
    output logic fail_o,
    output logic dac_cal_en_o
);

  // The X cycle counter counts down to zero in the last cycle of a
  // fixed-length instruction; it is loaded with the cycle count minus one.
  localparam int unsigned CNT_W = WAIT_W;
  localparam int unsigned DACW_CYCLES = (DAC_FRAME_LEN_P + 2) * DAC_DIV_P;
  localparam logic [CNT_W-1:0] SAMPLE_LAST = CNT_W'(CONV_CYCLES_P);
  localparam logic [CNT_W-1:0] DACW_LAST = CNT_W'(DACW_CYCLES - 1);
  localparam logic [CNT_W-1:0] TSTAMP_LAST = CNT_W'(1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned TS_FINE_PAD = PAYLOAD_W - FINE_W - PRESC_W;
  localparam int unsigned SAMPLE_PAD = PAYLOAD_W - FINE_W - SAMPLE_W;

  instr_t                d_word;

  // ---------------------------------------------------------------- state
  state_e                state_q;
  state_e                state_d;
  logic                  running_q;
  logic                  error_q;
  logic                  run_ok_q;
  logic                  mem_test_prev_q;
  err_e                  err_code_q;
  logic   [    PC_W-1:0] err_pc_q;
  logic                  cal_en_q;

  // X stage
  op_e                   x_op_q;
  logic   [  FINE_W-1:0] x_field_q;
  logic   [   CNT_W-1:0] cnt_q;
  logic   [   CNT_W-1:0] cnt_load;
  logic                  x_first_q;
  logic                  cnt_zero;
  logic                  cnt_one;
  logic                  x_last;

  // issue and stop decision
  logic                  run_start;
  logic                  at_boundary;
  logic                  abort_stop;
  logic                  ext_stop;
  logic                  kill_stop;
  logic                  d_fault;
  logic                  d_halt;
  logic                  fault_stop;
  logic                  halt_stop;
  logic                  stop;
  logic                  issue;
  logic                  bubble;
  err_e                  d_err_code;

  // trigger
  logic                  trig_sync;
  logic                  trig_prev_q;
  logic                  trig_rise;

  // fine-time compare
  logic   [  FINE_W-1:0] fine_minus_target;
  logic                  time_reached;
  logic                  time_equal;

  // records
  logic   [  FINE_W-1:0] ts_fine_q;
  logic   [ PRESC_W-1:0] ts_presc_q;
  logic                  fine_pending_q;
  logic                  coarse_push;
  logic                  sample_done;
  logic                  sample_push;

  // compare and run-scoped flags
  logic   [SAMPLE_W-1:0] last_sample_q;
  logic   [SAMPLE_W-1:0] cmp_lo_q;
  logic   [ PROG_AW-1:0] cmp_pc_q;
  logic                  cmp_fail;
  logic                  fail_event;
  logic                  late_event;
  logic                  timeout_event;
  logic                  flag_clear;
  logic                  fail_q;
  logic                  late_q;
  logic                  trig_timeout_q;
  logic   [ COUNT_W-1:0] fail_count_q;
  logic   [ COUNT_W-1:0] fail_count_base;
  logic                  first_fail_valid_q;
  logic                  first_fail_base;
  logic   [ PROG_AW-1:0] first_fail_pc_q;

  assign d_word = instr.instr;

  // ------------------------------------------------------------- trigger
  elver_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_trig_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (trig_i),
      .q_o   (trig_sync)
  );

  assign trig_rise = trig_sync & ~trig_prev_q;

  // --------------------------------------------------------- X last cycle
  // Wrapping fine-time compare: the target is reached when fine is at most
  // half the counter range past it; the zero difference is the exact match.
  assign fine_minus_target = tbase.fine - x_field_q;
  assign time_reached = ~fine_minus_target[FINE_W-1];
  assign time_equal = (fine_minus_target == '0);

  assign cnt_zero = (cnt_q == '0);
  assign cnt_one = (cnt_q == CNT_W'(1));

  // WAIT_TRIG loads its timeout t: the count reaches one in cycle E+t-1, and
  // t = 0 never gets there, so it waits for the trigger alone.
  always_comb begin
    case (x_op_q)
      OP_WAIT_TRIG: x_last = trig_rise | cnt_one;
      OP_WAIT_TIME: x_last = time_reached;
      default: x_last = cnt_zero;
    endcase
  end

  // -------------------------------------------------------- issue and stop
  // The RUN byte cycle and the last X cycle are the two issue points. Both
  // paths into the peripheral output flops are combinational by design.
  assign run_start = ctrl.run & run_ok_q;
  assign at_boundary = run_start | (running_q & x_last);
  assign abort_stop = running_q & ctrl.abort;
  // The external stop request acts as ABORT; an ABORT of the same cycle wins.
  assign ext_stop = running_q & ext_stop_i & ~ctrl.abort;
  assign kill_stop = abort_stop | ext_stop;

  // RUN selects no source, so a SAMPLE as instruction 0 has none.
  assign d_fault = instr.valid & ((d_word.err != ERR_NONE) |
                                  ((d_word.op == OP_SAMPLE) &
                                   ((adc.cur_src == SRC_NONE) | ~running_q)));
  assign d_halt = instr.valid & (d_word.op == OP_HALT);
  assign d_err_code = (d_word.err != ERR_NONE) ? d_word.err : ERR_NO_SOURCE;

  // ABORT wins over a HALT or an error halt decided in the same cycle.
  assign fault_stop = at_boundary & d_fault & ~kill_stop;
  assign halt_stop = at_boundary & d_halt & ~kill_stop;
  assign stop = kill_stop | fault_stop | halt_stop;
  assign issue = at_boundary & instr.valid & ~d_fault & ~d_halt & ~kill_stop;
  // An empty D at an issue point holds X idle for a cycle; the fetch unit
  // guarantees that this never happens while running.
  assign bubble = at_boundary & ~instr.valid & ~kill_stop;

  always_comb begin
    state_d = state_q;
    if (abort_stop) begin
      state_d = ST_ABORTED;
    end else if (ext_stop) begin
      state_d = ST_STOPPED;
    end else if (fault_stop) begin
      state_d = ST_ERROR;
    end else if (halt_stop) begin
      state_d = ST_DONE;
    end else if (run_start) begin
      state_d = ST_RUNNING;
    end
  end

  always_comb begin
    case (d_word.op)
      OP_WAIT: cnt_load = d_word.field;
      OP_WAIT_TRIG: cnt_load = d_word.field;
      OP_SAMPLE: cnt_load = SAMPLE_LAST;
      OP_DACW: cnt_load = DACW_LAST;
      OP_TSTAMP: cnt_load = TSTAMP_LAST;
      default: cnt_load = '0;
    endcase
  end

  // ------------------------------------------------------ peripheral requests
  assign instr.issue = issue;
  assign instr.flush = stop;

  assign adc.sel_req = issue & (d_word.op == OP_SEL);
  assign adc.sel_src = d_word.field[SRC_W-1:0];
  assign adc.sample_req = issue & (d_word.op == OP_SAMPLE);
  assign adc.safe = stop;

  assign dac.start = issue & (d_word.op == OP_DACW);
  assign dac.data = d_word.field[DAC_FRAME_MAX-1:0];
  assign dac.safe = stop;

  // ------------------------------------------------------------ records
  assign coarse_push = running_q & (x_op_q == OP_TSTAMP) & x_first_q;
  assign sample_done = running_q & (x_op_q == OP_SAMPLE) & cnt_zero & adc.sample_valid;
  // Word bit 0 of SAMPLE is nocap: the sample still reaches CMPW.
  assign sample_push = sample_done & ~x_field_q[0];

  // The fine record follows its coarse record unconditionally, so that an
  // ABORT in the coarse cycle still completes the pair.
  assign push.push = fine_pending_q | coarse_push | sample_push;
  assign push.pair_first = coarse_push;
  assign push.pair_second = fine_pending_q;

  always_comb begin
    if (fine_pending_q) begin
      push.tag = TAG_TS_FINE;
      push.payload = {ts_fine_q, {TS_FINE_PAD{1'b0}}, ts_presc_q};
    end else if (coarse_push) begin
      push.tag = TAG_TS_COARSE;
      push.payload = tbase.coarse;
    end else begin
      push.tag = adc.cur_src;
      push.payload = {ts_fine_q, {SAMPLE_PAD{1'b0}}, adc.sample_data};
    end
  end

  // ------------------------------------------------------ compare and flags
  assign cmp_fail = (last_sample_q < cmp_lo_q) | (last_sample_q > x_field_q[SAMPLE_W-1:0]);
  assign fail_event = running_q & (x_op_q == OP_CMPW_HI) & cmp_fail;
  // Past the target at issue, or jumped past it by a time-load port load on
  // the edge that began this cycle (a host load is never LATE).
  assign late_event = running_q & (x_op_q == OP_WAIT_TIME) &
                      (x_first_q | tbase.port_loaded) & time_reached & ~time_equal;
  assign timeout_event = running_q & (x_op_q == OP_WAIT_TRIG) & cnt_one & ~trig_rise;

  // Clear first, then the event of the same cycle.
  assign flag_clear = ctrl.clear_flags | run_start;
  assign fail_count_base = flag_clear ? '0 : fail_count_q;
  assign first_fail_base = flag_clear ? 1'b0 : first_fail_valid_q;

  // ------------------------------------------------------------- registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      running_q <= 1'b0;
      error_q <= 1'b0;
      run_ok_q <= 1'b0;
      mem_test_prev_q <= 1'b0;
      err_code_q <= ERR_NONE;
      err_pc_q <= '0;
      cal_en_q <= 1'b0;
      x_op_q <= OP_WAIT;
      cnt_q <= '0;
      x_first_q <= 1'b0;
      trig_prev_q <= 1'b0;
      fine_pending_q <= 1'b0;
      last_sample_q <= '0;
      fail_q <= 1'b0;
      late_q <= 1'b0;
      trig_timeout_q <= 1'b0;
      fail_count_q <= '0;
      first_fail_valid_q <= 1'b0;
      first_fail_pc_q <= '0;
    end else begin
      state_q <= state_d;
      running_q <= (state_d == ST_RUNNING);
      error_q <= (state_d == ST_ERROR);
      // Fetch refreshes its idle prefetch in the cycle after a stop edge,
      // and in the two cycles after a memory test, whose last cycle leaves
      // the program RAM's read port to the test port.
      run_ok_q <= ~run_start & ~running_q & ~mem_test_i & ~mem_test_prev_q;
      mem_test_prev_q <= mem_test_i;

      if (run_start) begin
        err_code_q <= ERR_NONE;
        err_pc_q   <= '0;
      end
      if (fault_stop) begin
        err_code_q <= d_err_code;
        err_pc_q   <= d_word.pc;
      end

      if (stop) begin
        cal_en_q <= 1'b0;
      end else if (issue & (d_word.op == OP_CAL_ON)) begin
        cal_en_q <= 1'b1;
      end else if (issue & (d_word.op == OP_CAL_OFF)) begin
        cal_en_q <= 1'b0;
      end

      x_first_q <= issue;
      if (issue) begin
        x_op_q <= d_word.op;
        cnt_q  <= cnt_load;
      end else if (bubble) begin
        x_op_q <= OP_WAIT;
        cnt_q  <= '0;
      end else if (!cnt_zero) begin
        cnt_q <= cnt_q - CNT_W'(1);
      end

      trig_prev_q <= trig_sync;
      fine_pending_q <= coarse_push;

      if (run_start) begin
        last_sample_q <= '0;
      end else if (sample_done) begin
        last_sample_q <= adc.sample_data;
      end

      fail_q <= (fail_q & ~flag_clear) | fail_event;
      late_q <= (late_q & ~flag_clear) | late_event;
      trig_timeout_q <= (trig_timeout_q & ~flag_clear) | timeout_event;

      if (fail_event && (fail_count_base != COUNT_MAX)) begin
        fail_count_q <= fail_count_base + COUNT_W'(1);
      end else begin
        fail_count_q <= fail_count_base;
      end

      if (fail_event && !first_fail_base) begin
        first_fail_valid_q <= 1'b1;
        first_fail_pc_q <= cmp_pc_q;
      end else if (flag_clear) begin
        first_fail_valid_q <= 1'b0;
        first_fail_pc_q <= '0;
      end
    end
  end

  // Data registers: only read while the instruction that wrote them is in X,
  // so they need no reset. X keeps the field bits that it reads after issue:
  // the fine target, the high bound and nocap.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      x_field_q <= d_word.field[FINE_W-1:0];
    end
    if (issue && (d_word.op == OP_CMPW)) begin
      cmp_lo_q <= d_word.field[SAMPLE_W-1:0];
      cmp_pc_q <= d_word.pc[PROG_AW-1:0];
    end
    // Fine time and prescaler of cycle E, for the sample and TS_FINE records.
    if (x_first_q) begin
      ts_fine_q  <= tbase.fine;
      ts_presc_q <= tbase.presc;
    end
  end

  // ------------------------------------------------------------- outputs
  assign ctrl.run_ok = run_ok_q;
  assign ctrl.mem_test = mem_test_i;
  assign ctrl.state = state_q;
  assign ctrl.err_code = err_code_q;
  assign ctrl.err_pc = err_pc_q;
  assign ctrl.fail_flag = fail_q;
  assign ctrl.late_flag = late_q;
  assign ctrl.trig_timeout_flag = trig_timeout_q;
  assign ctrl.fail_count = fail_count_q;
  assign ctrl.first_fail_valid = first_fail_valid_q;
  assign ctrl.first_fail_pc = first_fail_pc_q;

  assign running_o = running_q;
  assign error_o = error_q;
  assign fail_o = fail_q;
  assign dac_cal_en_o = cal_en_q;

endmodule
