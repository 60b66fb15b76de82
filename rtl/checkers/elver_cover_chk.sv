// Test-plan cover points of elver-seq (the specification's "Test plan"):
// loop counts and folding, WAIT_TIME and WAIT_TRIG edges, FIFO limits, ABORT
// per instruction kind, CS release per command byte, error codes, BUSY
// refusals and stream rewinds. Bound into elver_core; never synthesized.
module elver_cover_chk
  import elver_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    // command port
    input logic                             cmd_frame_start,
    input logic                             cmd_rx_valid,
    input logic   [                    7:0] cmd_rx_byte,
    input logic                             cmd_frame_end,
    input logic                             cmd_frame_error,
    // run control
    input logic                             ctrl_run_ok,
    input state_e                           ctrl_state,
    // instruction stream into X
    input op_e                              instr_op,
    input logic   [         LOOP_CNT_W-1:0] instr_loop_count,
    input logic                             instr_issue,
    // execute stage
    input op_e                              x_op,
    input logic                             x_first,
    input logic                             x_running,
    input logic                             x_cnt_one,
    input logic                             x_trig_rise,
    input logic                             x_time_reached,
    input logic                             x_time_equal,
    input logic   [             FINE_W-1:0] x_fine_minus_target,
    input logic                             x_at_boundary,
    input logic                             x_abort_stop,
    input logic                             x_d_halt,
    input logic                             x_d_fault,
    input logic                             x_fault_stop,
    input err_e                             x_err_code,
    // time base
    input logic   [             FINE_W-1:0] time_fine,
    // fetch loop stack
    input logic                             f_fly_valid,
    input logic                             f_drop,
    input logic                             f_fold,
    input logic                             f_loop_ok,
    input logic                             f_inner_more,
    input logic                             f_outer_hit,
    input logic                             f_outer_more,
    // capture FIFO
    input logic                             push_valid,
    input logic                             push_pair_first,
    input logic                             fifo_accept,
    input logic                             fifo_drop,
    input logic                             fifo_commit_ok,
    input logic   [$clog2(CAP_DEPTH)+1-1:0] capr_level,
    input logic                             capr_rewind,
    input logic                             capr_pending
);

  localparam int unsigned LOOP_MAX = (1 << LOOP_CNT_W) - 1;
  localparam int unsigned REC_BYTES = REC_W / 8;
  // Complete bytes counted in a frame; saturates above the longest command.
  localparam int unsigned BYTE_CNT_W = 4;
  localparam logic [BYTE_CNT_W-1:0] BYTE_CNT_MAX = '1;
  localparam logic [FINE_W-1:0] FINE_LAST = '1;
  localparam int unsigned WRITE_ACT_BYTE = 4;
  localparam int unsigned READ_ACT_BYTE = 1;
  // STREAM: bytes 0 and 1, then records of REC_BYTES bytes.
  localparam int unsigned STREAM_HEAD = 2;

  // ------------------------------------------------------ frame tracking
  // Complete bytes of the current frame, the command byte, and the record
  // position of the byte being sent once a STREAM reaches its records. The
  // "now" values count a byte completing in this cycle, since a frame end
  // may share its cycle with the byte cycle.
  logic [BYTE_CNT_W-1:0] byte_cnt_q;
  logic [BYTE_CNT_W-1:0] byte_cnt_now;
  logic [           7:0] cmd_q;
  logic [           7:0] cmd_now;
  logic [           2:0] rec_pos_q;
  logic [           2:0] rec_pos_now;

  always_comb begin
    byte_cnt_now = byte_cnt_q;
    cmd_now = cmd_q;
    rec_pos_now = rec_pos_q;
    if (cmd_rx_valid) begin
      if (byte_cnt_q != BYTE_CNT_MAX) begin
        byte_cnt_now = byte_cnt_q + BYTE_CNT_W'(1);
      end
      if (byte_cnt_q == '0) begin
        cmd_now = cmd_rx_byte;
      end
      if (32'(byte_cnt_q) >= STREAM_HEAD) begin
        rec_pos_now = (32'(rec_pos_q) == REC_BYTES - 1) ? '0 : rec_pos_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      byte_cnt_q <= '0;
      cmd_q      <= CMD_NOP;
      rec_pos_q  <= '0;
    end else if (cmd_frame_start || cmd_frame_end || cmd_frame_error) begin
      byte_cnt_q <= '0;
      cmd_q      <= CMD_NOP;
      rec_pos_q  <= '0;
    end else begin
      byte_cnt_q <= byte_cnt_now;
      cmd_q      <= cmd_now;
      rec_pos_q  <= rec_pos_now;
    end
  end

  logic cmd_byte_now;
  logic running;
  assign cmd_byte_now = cmd_rx_valid && (byte_cnt_q == '0);
  assign running = (ctrl_state == ST_RUNNING);

  // ------------------------------------------------- fine wrap in a wait
  logic [FINE_W-1:0] fine_prev_q;
  logic              wait_wrapped_q;
  logic              fine_wrap;
  assign fine_wrap = (time_fine == '0) && (fine_prev_q == FINE_LAST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fine_prev_q    <= '0;
      wait_wrapped_q <= 1'b0;
    end else begin
      fine_prev_q <= time_fine;
      if (instr_issue) begin
        wait_wrapped_q <= 1'b0;
      end else if (x_running && (x_op == OP_WAIT_TIME) && fine_wrap) begin
        wait_wrapped_q <= 1'b1;
      end
    end
  end

  logic issue_loop;
  logic x_wait_time;
  logic x_wait_trig;
  logic seq_fold;
  assign issue_loop = instr_issue && (instr_op == OP_LOOP);
  assign x_wait_time = x_running && (x_op == OP_WAIT_TIME);
  assign x_wait_trig = x_running && (x_op == OP_WAIT_TRIG);
  // An ENDLOOP reached by the sequential successor (not a LOOP-0 skip).
  assign seq_fold = f_fly_valid && !f_drop && f_fold && !f_loop_ok;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // --------------------------------------------------------------- loops
  cov_loop_count_0 :
  cover property (issue_loop && (instr_loop_count == '0));
  cov_loop_count_1 :
  cover property (issue_loop && (instr_loop_count == 16'd1));
  cov_loop_count_max :
  cover property (issue_loop && (32'(instr_loop_count) == LOOP_MAX));
  // Two ENDLOOPs in a row: the inner loop ends onto the outer end, which
  // either redirects to the outer start or ends the outer loop as well.
  cov_endloop_pair_outer_again :
  cover property (seq_fold && !f_inner_more && f_outer_hit && f_outer_more);
  cov_endloop_pair_both_end :
  cover property (seq_fold && !f_inner_more && f_outer_hit && !f_outer_more);
  // A LOOP-0 skip that lands on an active loop end.
  cov_loop_skip_onto_end :
  cover property (f_fly_valid && !f_drop && f_fold && f_loop_ok);

  // ----------------------------------------------------------- WAIT_TIME
  cov_wait_time_on_time_at_issue :
  cover property (x_wait_time && x_first && x_time_equal);
  cov_wait_time_on_time_after_wait :
  cover property (x_wait_time && !x_first && x_time_equal && !wait_wrapped_q);
  cov_wait_time_one_tick_late :
  cover property (x_wait_time && x_first && (x_fine_minus_target == FINE_W'(1)));
  cov_wait_time_across_wrap :
  cover property (x_wait_time && x_time_reached && wait_wrapped_q);

  // ----------------------------------------------------------- WAIT_TRIG
  cov_wait_trig_last_cycle :
  cover property (x_wait_trig && x_cnt_one && x_trig_rise);
  cov_wait_trig_timeout :
  cover property (x_wait_trig && x_cnt_one && !x_trig_rise);

  // ---------------------------------------------------------------- FIFO
  cov_fifo_full_commit_push :
  cover property (push_valid && !push_pair_first && fifo_accept && fifo_commit_ok &&
                  (32'(capr_level) == CAP_DEPTH));
  cov_fifo_full_drop :
  cover property (push_valid && !push_pair_first && fifo_drop);
  cov_tstamp_pair_dropped :
  cover property (push_valid && push_pair_first && fifo_drop);

  // ------------------------------------------------- ABORT per X content
  logic abort_x;
  assign abort_x = x_abort_stop;
  cov_abort_wait :
  cover property (abort_x && (x_op == OP_WAIT));
  cov_abort_wait_trig :
  cover property (abort_x && (x_op == OP_WAIT_TRIG));
  cov_abort_wait_time :
  cover property (abort_x && (x_op == OP_WAIT_TIME));
  cov_abort_sel :
  cover property (abort_x && (x_op == OP_SEL));
  cov_abort_sample :
  cover property (abort_x && (x_op == OP_SAMPLE));
  cov_abort_dacw :
  cover property (abort_x && (x_op == OP_DACW));
  cov_abort_cmpw :
  cover property (abort_x && (x_op == OP_CMPW));
  cov_abort_cmpw_hi :
  cover property (abort_x && (x_op == OP_CMPW_HI));
  cov_abort_tstamp_coarse :
  cover property (abort_x && (x_op == OP_TSTAMP) && x_first);
  cov_abort_tstamp_fine :
  cover property (abort_x && (x_op == OP_TSTAMP) && !x_first);
  cov_abort_cal_off :
  cover property (abort_x && (x_op == OP_CAL_OFF));
  cov_abort_cal_on :
  cover property (abort_x && (x_op == OP_CAL_ON));
  cov_abort_loop :
  cover property (abort_x && (x_op == OP_LOOP));
  // HALT and a faulty word never enter X: ABORT wins in their decision cycle.
  cov_abort_on_halt :
  cover property (abort_x && x_at_boundary && x_d_halt);
  cov_abort_on_fault :
  cover property (abort_x && x_at_boundary && x_d_fault);

  // --------------------------------------------------------- error codes
  cov_err_illegal :
  cover property (x_fault_stop && (x_err_code == ERR_ILLEGAL));
  cov_err_loop_depth :
  cover property (x_fault_stop && (x_err_code == ERR_LOOP_DEPTH));
  cov_err_struct :
  cover property (x_fault_stop && (x_err_code == ERR_STRUCT));
  cov_err_unwritten :
  cover property (x_fault_stop && (x_err_code == ERR_UNWRITTEN));
  cov_err_pc_overflow :
  cover property (x_fault_stop && (x_err_code == ERR_PC_OVERFLOW));
  cov_err_no_source :
  cover property (x_fault_stop && (x_err_code == ERR_NO_SOURCE));

  // ------------------------------------------------------- BUSY refusals
  logic run_byte;
  assign run_byte = cmd_byte_now && (cmd_rx_byte == CMD_RUN);
  cov_busy_run_running :
  cover property (run_byte && !ctrl_run_ok && running);
  cov_busy_run_after_stop :
  cover property (run_byte && !ctrl_run_ok && !running);
  cov_busy_write_word :
  cover property (cmd_rx_valid && (cmd_q == CMD_WRITE_WORD) &&
                  (32'(byte_cnt_q) == WRITE_ACT_BYTE) && running);
  cov_busy_read_word :
  cover property (cmd_rx_valid && (cmd_q == CMD_READ_WORD) &&
                  (32'(byte_cnt_q) == READ_ACT_BYTE) && running);

  // ------------------------------------- CS release mid-byte, every byte
  // In byte 0 the command is not known yet; later bytes per command. Each
  // point is written out: Verilator merges the cover points of a generate
  // loop unless every instance is counted apart, which slows the builds.
  logic release_mid;
  logic rel_read_id;
  logic rel_write_word;
  logic rel_read_word;
  logic rel_read_status;
  logic rel_read_time;
  logic rel_load_time;
  logic rel_stream;
  logic rel_record;
  assign release_mid = cmd_frame_error;
  assign rel_read_id = release_mid && (cmd_now == CMD_READ_ID);
  assign rel_write_word = release_mid && (cmd_now == CMD_WRITE_WORD);
  assign rel_read_word = release_mid && (cmd_now == CMD_READ_WORD);
  assign rel_read_status = release_mid && (cmd_now == CMD_READ_STATUS);
  assign rel_read_time = release_mid && (cmd_now == CMD_READ_TIME);
  assign rel_load_time = release_mid && (cmd_now == CMD_LOAD_TIME);
  assign rel_stream = release_mid && (cmd_now == CMD_STREAM);
  assign rel_record = rel_stream && (32'(byte_cnt_now) >= STREAM_HEAD);

  cov_release_cmd_byte :
  cover property (release_mid && (byte_cnt_now == '0));
  cov_release_read_id_1 :
  cover property (rel_read_id && (byte_cnt_now == 4'd1));
  cov_release_read_id_2 :
  cover property (rel_read_id && (byte_cnt_now == 4'd2));
  cov_release_read_id_3 :
  cover property (rel_read_id && (byte_cnt_now == 4'd3));
  cov_release_read_id_4 :
  cover property (rel_read_id && (byte_cnt_now == 4'd4));
  cov_release_read_id_5 :
  cover property (rel_read_id && (byte_cnt_now == 4'd5));
  cov_release_write_word_1 :
  cover property (rel_write_word && (byte_cnt_now == 4'd1));
  cov_release_write_word_2 :
  cover property (rel_write_word && (byte_cnt_now == 4'd2));
  cov_release_write_word_3 :
  cover property (rel_write_word && (byte_cnt_now == 4'd3));
  cov_release_write_word_4 :
  cover property (rel_write_word && (byte_cnt_now == 4'd4));
  cov_release_read_word_1 :
  cover property (rel_read_word && (byte_cnt_now == 4'd1));
  cov_release_read_word_2 :
  cover property (rel_read_word && (byte_cnt_now == 4'd2));
  cov_release_read_word_3 :
  cover property (rel_read_word && (byte_cnt_now == 4'd3));
  cov_release_read_word_4 :
  cover property (rel_read_word && (byte_cnt_now == 4'd4));
  cov_release_read_word_5 :
  cover property (rel_read_word && (byte_cnt_now == 4'd5));
  cov_release_read_status_1 :
  cover property (rel_read_status && (byte_cnt_now == 4'd1));
  cov_release_read_status_2 :
  cover property (rel_read_status && (byte_cnt_now == 4'd2));
  cov_release_read_status_3 :
  cover property (rel_read_status && (byte_cnt_now == 4'd3));
  cov_release_read_status_4 :
  cover property (rel_read_status && (byte_cnt_now == 4'd4));
  cov_release_read_status_5 :
  cover property (rel_read_status && (byte_cnt_now == 4'd5));
  cov_release_read_status_6 :
  cover property (rel_read_status && (byte_cnt_now == 4'd6));
  cov_release_read_status_7 :
  cover property (rel_read_status && (byte_cnt_now == 4'd7));
  cov_release_read_status_8 :
  cover property (rel_read_status && (byte_cnt_now == 4'd8));
  cov_release_read_status_9 :
  cover property (rel_read_status && (byte_cnt_now == 4'd9));
  cov_release_read_status_10 :
  cover property (rel_read_status && (byte_cnt_now == 4'd10));
  cov_release_read_status_11 :
  cover property (rel_read_status && (byte_cnt_now == 4'd11));
  cov_release_read_time_1 :
  cover property (rel_read_time && (byte_cnt_now == 4'd1));
  cov_release_read_time_2 :
  cover property (rel_read_time && (byte_cnt_now == 4'd2));
  cov_release_read_time_3 :
  cover property (rel_read_time && (byte_cnt_now == 4'd3));
  cov_release_read_time_4 :
  cover property (rel_read_time && (byte_cnt_now == 4'd4));
  cov_release_read_time_5 :
  cover property (rel_read_time && (byte_cnt_now == 4'd5));
  cov_release_read_time_6 :
  cover property (rel_read_time && (byte_cnt_now == 4'd6));
  cov_release_read_time_7 :
  cover property (rel_read_time && (byte_cnt_now == 4'd7));
  cov_release_load_time_1 :
  cover property (rel_load_time && (byte_cnt_now == 4'd1));
  cov_release_load_time_2 :
  cover property (rel_load_time && (byte_cnt_now == 4'd2));
  cov_release_load_time_3 :
  cover property (rel_load_time && (byte_cnt_now == 4'd3));
  cov_release_load_time_4 :
  cover property (rel_load_time && (byte_cnt_now == 4'd4));
  cov_release_load_time_5 :
  cover property (rel_load_time && (byte_cnt_now == 4'd5));
  cov_release_load_time_6 :
  cover property (rel_load_time && (byte_cnt_now == 4'd6));
  cov_release_stream_byte_1 :
  cover property (rel_stream && (byte_cnt_now == 4'd1));
  cov_release_stream_record_0 :
  cover property (rel_record && (rec_pos_now == 3'd0));
  cov_release_stream_record_1 :
  cover property (rel_record && (rec_pos_now == 3'd1));
  cov_release_stream_record_2 :
  cover property (rel_record && (rec_pos_now == 3'd2));
  cov_release_stream_record_3 :
  cover property (rel_record && (rec_pos_now == 3'd3));
  cov_release_stream_record_4 :
  cover property (rel_record && (rec_pos_now == 3'd4));

  // ------------------------------------ stream rewind, every record byte
  // The frame ends with a taken record not committed, mid-byte or at the
  // boundary before the byte at record position p.
  logic rewind_taken;
  logic rewind_mid;
  logic rewind_boundary;
  assign rewind_taken = capr_rewind && capr_pending && (cmd_now == CMD_STREAM) &&
      (32'(byte_cnt_now) >= STREAM_HEAD);
  assign rewind_mid = rewind_taken && cmd_frame_error;
  assign rewind_boundary = rewind_taken && cmd_frame_end;
  cov_rewind_mid_byte_0 :
  cover property (rewind_mid && (rec_pos_now == 3'd0));
  cov_rewind_mid_byte_1 :
  cover property (rewind_mid && (rec_pos_now == 3'd1));
  cov_rewind_mid_byte_2 :
  cover property (rewind_mid && (rec_pos_now == 3'd2));
  cov_rewind_mid_byte_3 :
  cover property (rewind_mid && (rec_pos_now == 3'd3));
  cov_rewind_mid_byte_4 :
  cover property (rewind_mid && (rec_pos_now == 3'd4));
  cov_rewind_boundary_0 :
  cover property (rewind_boundary && (rec_pos_now == 3'd0));
  cov_rewind_boundary_1 :
  cover property (rewind_boundary && (rec_pos_now == 3'd1));
  cov_rewind_boundary_2 :
  cover property (rewind_boundary && (rec_pos_now == 3'd2));
  cov_rewind_boundary_3 :
  cover property (rewind_boundary && (rec_pos_now == 3'd3));
  cov_rewind_boundary_4 :
  cover property (rewind_boundary && (rec_pos_now == 3'd4));

endmodule
