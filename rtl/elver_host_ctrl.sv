// Host command decoder on the byte-stream command port: status summary and
// responses, host sticky flags, program word access, run control, time load
// and read, and capture record streaming.
module elver_host_ctrl
  import elver_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
          elver_cmd_if.host    cmd,
          elver_prog_if.host   prog,
          elver_ctrl_if.host   ctrl,
          elver_time_if.host   tbase,
          elver_capr_if.reader capr
);

  localparam int unsigned BYTE_W = 8;
  // Response shifter: the longest response is the status register.
  localparam int unsigned RESP_W = STATUS_BYTES * BYTE_W;
  // Payload shifter: LOAD_TIME keeps its first five payload bytes here and
  // takes the sixth straight from the received byte.
  localparam int unsigned PAY_BYTES = 5;
  localparam int unsigned PAY_W = PAY_BYTES * BYTE_W;
  localparam int unsigned WORD_BYTES = PROG_WIDTH / BYTE_W;
  localparam int unsigned TIME_W = COARSE_W + FINE_W;
  localparam int unsigned ID_W = 4 * BYTE_W;

  // Received byte index within a frame, saturating.
  localparam int unsigned RX_IDX_W = 3;
  localparam logic [RX_IDX_W-1:0] RX_IDX_CMD = 3'd0;
  localparam logic [RX_IDX_W-1:0] RX_IDX_READ_ACT = 3'd1;
  localparam logic [RX_IDX_W-1:0] RX_IDX_WRITE_ACT = 3'd4;
  localparam logic [RX_IDX_W-1:0] RX_IDX_TIME_ACT = 3'd6;
  localparam logic [RX_IDX_W-1:0] RX_IDX_MAX = 3'd7;

  // Sent byte index within a frame: bytes 0 and 1 carry the summary, every
  // later byte is response data (saturates at TX_IDX_DATA).
  localparam int unsigned TX_IDX_W = 2;
  localparam logic [TX_IDX_W-1:0] TX_IDX_FIRST = 2'd0;
  localparam logic [TX_IDX_W-1:0] TX_IDX_DATA = 2'd2;

  // Byte position within a streamed record.
  localparam int unsigned REC_BYTES = REC_W / BYTE_W;
  localparam int unsigned REC_POS_W = $clog2(REC_BYTES);
  localparam logic [REC_POS_W-1:0] REC_POS_FIRST = '0;
  localparam logic [REC_POS_W-1:0] REC_POS_LAST = REC_POS_W'(REC_BYTES - 1);

  localparam logic [BYTE_W-1:0] BYTE_ZERO = 8'h00;

  // ------------------------------------------------------------ state
  logic [ RX_IDX_W-1:0] rx_index_q;
  logic [ TX_IDX_W-1:0] tx_index_q;
  logic [REC_POS_W-1:0] rec_pos_q;
  // Multi-byte commands waiting for the byte on which they act.
  logic                 pend_write_q;
  logic                 pend_read_q;
  logic                 pend_time_q;
  logic                 stream_q;
  logic                 taken_q;
  logic                 rd_wait_q;
  logic                 wr_en_q;
  logic                 rd_req_q;
  logic                 framing_q;
  logic                 busy_q;
  logic                 bad_cmd_q;
  logic                 collision_q;
  logic [   RESP_W-1:0] resp_q;
  logic [    PAY_W-1:0] pay_q;

  // ------------------------------------------------------------ decode
  logic                 cmd_byte;
  logic                 cmd_known;
  logic                 cmd_run;
  logic                 cmd_abort;
  logic                 cmd_clear_flags;
  logic                 cmd_clear_fifo;
  logic                 cmd_stream;
  logic                 cmd_write;
  logic                 cmd_read;
  logic                 cmd_load_time;
  logic                 pay_byte;
  logic                 read_act;
  logic                 write_act;
  logic                 time_act;
  logic                 running;
  logic                 prog_blocked;
  logic                 read_addr_bad;
  logic                 write_addr_bad;
  logic                 read_go;
  logic                 write_go;
  logic                 frame_done;
  logic                 pending_after;
  logic                 framing_set;
  logic                 busy_set;
  logic                 bad_cmd_set;
  logic [   BYTE_W-1:0] write_addr_byte;

  // ------------------------------------------------------------ send side
  logic [ TX_IDX_W-1:0] tx_index;
  logic                 tx_data_phase;
  logic                 rec_first;
  logic                 rec_load;
  logic                 resp_shift;
  logic [   BYTE_W-1:0] summary;
  logic [   BYTE_W-1:0] flags_byte;
  logic [   RESP_W-1:0] status_snapshot;
  logic [   RESP_W-1:0] cmd_response;
  logic [PAYLOAD_W-1:0] rec_payload;

  // ================================================================ decode
  assign cmd_byte = cmd.rx_valid & (rx_index_q == RX_IDX_CMD);
  assign cmd_run = cmd_byte & (cmd.rx_byte == CMD_RUN);
  assign cmd_abort = cmd_byte & (cmd.rx_byte == CMD_ABORT);
  assign cmd_clear_flags = cmd_byte & (cmd.rx_byte == CMD_CLEAR_FLAGS);
  assign cmd_clear_fifo = cmd_byte & (cmd.rx_byte == CMD_CLEAR_FIFO);
  assign cmd_stream = cmd_byte & (cmd.rx_byte == CMD_STREAM);
  assign cmd_write = cmd_byte & (cmd.rx_byte == CMD_WRITE_WORD);
  assign cmd_read = cmd_byte & (cmd.rx_byte == CMD_READ_WORD);
  assign cmd_load_time = cmd_byte & (cmd.rx_byte == CMD_LOAD_TIME);

  always_comb begin
    unique case (cmd.rx_byte)
      CMD_NOP,
      CMD_READ_ID,
      CMD_WRITE_WORD,
      CMD_READ_WORD,
      CMD_READ_STATUS,
      CMD_READ_TIME,
      CMD_RUN,
      CMD_ABORT,
      CMD_LOAD_TIME,
      CMD_STREAM,
      CMD_CLEAR_FLAGS,
      CMD_CLEAR_FIFO:
      cmd_known = 1'b1;
      default: cmd_known = 1'b0;
    endcase
  end

  assign running = (ctrl.state == ST_RUNNING);
  // The program memory belongs to the running program or to a memory test.
  assign prog_blocked = running | ctrl.mem_test;

  // Payload bytes of a command still waiting for its acting byte.
  assign pay_byte = cmd.rx_valid & (pend_write_q | pend_read_q | pend_time_q);
  assign read_act = cmd.rx_valid & pend_read_q & (rx_index_q == RX_IDX_READ_ACT);
  assign write_act = cmd.rx_valid & pend_write_q & (rx_index_q == RX_IDX_WRITE_ACT);
  assign time_act = cmd.rx_valid & pend_time_q & (rx_index_q == RX_IDX_TIME_ACT);

  // READ_WORD takes its address from the byte it acts on; WRITE_WORD's
  // address is the first of the bytes already held in the payload shifter.
  assign write_addr_byte = pay_q[(WORD_BYTES-1)*BYTE_W+:BYTE_W];
  assign read_addr_bad = (32'(cmd.rx_byte) >= PROG_DEPTH);
  assign write_addr_bad = (32'(write_addr_byte) >= PROG_DEPTH);
  // A refusal while running takes precedence over the address check.
  assign read_go = read_act & ~prog_blocked & ~read_addr_bad;
  assign write_go = write_act & ~prog_blocked & ~write_addr_bad;

  assign frame_done = cmd.frame_end | cmd.frame_error;
  // Whether a multi-byte command is still incomplete once this cycle's byte
  // is counted (a byte cycle may share its cycle with the frame end).
  assign pending_after = (pend_write_q & ~write_act)
                       | (pend_read_q & ~read_act)
                       | (pend_time_q & ~time_act)
                       | cmd_write
                       | cmd_read
                       | cmd_load_time;

  assign framing_set = cmd.frame_error | (cmd.frame_end & pending_after);
  assign busy_set = (cmd_run & (~ctrl.run_ok | ctrl.mem_test))
                  | ((read_act | write_act) & prog_blocked);
  assign bad_cmd_set = (cmd_byte & ~cmd_known)
                     | (read_act & ~prog_blocked & read_addr_bad)
                     | (write_act & ~prog_blocked & write_addr_bad);

  // Run control is combinational in the byte cycle: instruction 0 issues on
  // the next edge, with no register between the SPI byte and the issue.
  assign ctrl.run = cmd_run & ctrl.run_ok & ~ctrl.mem_test;
  assign ctrl.abort = cmd_abort;
  assign ctrl.clear_flags = cmd_clear_flags;
  assign capr.clear_flags = cmd_clear_flags;
  assign capr.clear_fifo = cmd_clear_fifo;

  assign tbase.load = time_act;
  assign tbase.load_coarse = pay_q[PAY_W-1-:COARSE_W];
  assign tbase.load_fine = {pay_q[FINE_W-BYTE_W-1:0], cmd.rx_byte};

  // After WRITE_WORD's last byte is shifted in, the payload shifter holds
  // address and word; after READ_WORD's address byte it holds the address.
  assign prog.wr_en = wr_en_q;
  assign prog.wr_addr = pay_q[PROG_WIDTH+:PROG_AW];
  assign prog.wr_data = pay_q[PROG_WIDTH-1:0];
  assign prog.rd_req = rd_req_q;
  assign prog.rd_addr = pay_q[PROG_AW-1:0];

  // ================================================================ frame
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_index_q   <= RX_IDX_CMD;
      pend_write_q <= 1'b0;
      pend_read_q  <= 1'b0;
      pend_time_q  <= 1'b0;
      stream_q     <= 1'b0;
    end else if (cmd.frame_start | frame_done) begin
      rx_index_q   <= RX_IDX_CMD;
      pend_write_q <= 1'b0;
      pend_read_q  <= 1'b0;
      pend_time_q  <= 1'b0;
      stream_q     <= 1'b0;
    end else if (cmd.rx_valid) begin
      if (rx_index_q != RX_IDX_MAX) begin
        rx_index_q <= rx_index_q + RX_IDX_W'(1);
      end
      pend_write_q <= (pend_write_q & ~write_act) | cmd_write;
      pend_read_q  <= (pend_read_q & ~read_act) | cmd_read;
      pend_time_q  <= (pend_time_q & ~time_act) | cmd_load_time;
      stream_q     <= stream_q | cmd_stream;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pay_q <= '0;
    end else if (pay_byte) begin
      pay_q <= {pay_q[PAY_W-BYTE_W-1:0], cmd.rx_byte};
    end
  end

  // Program access requests leave from flops on the edge after the byte
  // cycle.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_en_q   <= 1'b0;
      rd_req_q  <= 1'b0;
      rd_wait_q <= 1'b0;
    end else begin
      wr_en_q  <= write_go;
      rd_req_q <= read_go;
      if (read_go) begin
        rd_wait_q <= 1'b1;
      end else if (prog.rd_valid) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  // Host sticky flags: an event in the cycle of a clear leaves the flag set.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      framing_q <= 1'b0;
      busy_q    <= 1'b0;
      bad_cmd_q <= 1'b0;
      collision_q <= 1'b0;
    end else begin
      framing_q <= (framing_q & ~cmd_clear_flags) | framing_set;
      busy_q    <= (busy_q & ~cmd_clear_flags) | busy_set;
      bad_cmd_q <= (bad_cmd_q & ~cmd_clear_flags) | bad_cmd_set;
      collision_q <= (collision_q & ~cmd_clear_flags) | cmd.refused;
    end
  end

  // ================================================================ send
  always_comb begin
    flags_byte                    = '0;
    flags_byte[FLAG_FAIL]         = ctrl.fail_flag;
    flags_byte[FLAG_LATE]         = ctrl.late_flag;
    flags_byte[FLAG_TRIG_TIMEOUT] = ctrl.trig_timeout_flag;
    flags_byte[FLAG_OVERFLOW]     = capr.overflow;
    flags_byte[FLAG_FRAMING]      = framing_q;
    flags_byte[FLAG_BUSY]         = busy_q;
    flags_byte[FLAG_BAD_CMD]      = bad_cmd_q;
    flags_byte[FLAG_COLLISION]    = collision_q;
  end

  always_comb begin
    summary                                = '0;
    summary[SUM_STATE_LSB+:$bits(state_e)] = ctrl.state;
    summary[SUM_CAP_AVAIL]                 = (capr.level != '0);
    summary[SUM_FAIL]                      = ctrl.fail_flag;
    summary[SUM_OVERFLOW]                  = capr.overflow;
    summary[SUM_TIMING]                    = ctrl.late_flag | ctrl.trig_timeout_flag;
    summary[SUM_HOST_ERR]                  = framing_q | busy_q | bad_cmd_q | collision_q;
  end

  // Status register bytes 0..9, byte 0 in the top byte of the shifter.
  assign status_snapshot = {
    BYTE_W'(ctrl.state),
    BYTE_W'(ctrl.err_code),
    BYTE_W'(ctrl.err_pc),
    flags_byte,
    BYTE_W'(capr.level),
    capr.dropped_count,
    ctrl.fail_count,
    ctrl.first_fail_valid,
    1'b0,
    ctrl.first_fail_pc
  };

  // Response of each command from frame byte 2 on, loaded in the command's
  // byte cycle: the snapshots are coherent to that cycle.
  always_comb begin
    unique case (cmd.rx_byte)
      CMD_READ_STATUS: cmd_response = status_snapshot;
      CMD_READ_TIME: cmd_response = {tbase.coarse, tbase.fine, (RESP_W - TIME_W)'(0)};
      CMD_READ_ID:
      cmd_response = {ID_BYTE0, ID_BYTE1, ID_VER_MAJOR, ID_VER_MINOR, (RESP_W - ID_W)'(0)};
      default: cmd_response = '0;
    endcase
  end

  assign tx_index = cmd.frame_start ? TX_IDX_FIRST : tx_index_q;
  assign tx_data_phase = (tx_index == TX_IDX_DATA);
  assign rec_first = tx_data_phase & stream_q & (rec_pos_q == REC_POS_FIRST);
  assign rec_load = cmd.tx_load & rec_first;
  assign resp_shift = cmd.tx_load & tx_data_phase & ~rec_first;
  assign rec_payload = capr.head_valid ? capr.head_record[PAYLOAD_W-1:0] : '0;

  // The byte to send never depends on the byte received in the same cycle.
  always_comb begin
    if (!tx_data_phase) begin
      cmd.tx_byte = summary;
    end else if (rec_first) begin
      cmd.tx_byte = capr.head_valid ? capr.head_record[REC_W-1-:BYTE_W] : BYTE_ZERO;
    end else begin
      cmd.tx_byte = resp_q[RESP_W-1-:BYTE_W];
    end
  end

  // A record is taken when its first byte is loaded and committed when the
  // first byte of the next one is loaded, that is once its last bit is out.
  assign capr.take   = rec_load & capr.head_valid;
  assign capr.commit = rec_load & taken_q;
  assign capr.rewind = frame_done & taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_index_q <= TX_IDX_FIRST;
      rec_pos_q  <= REC_POS_FIRST;
    end else if (frame_done) begin
      tx_index_q <= TX_IDX_FIRST;
      rec_pos_q  <= REC_POS_FIRST;
    end else if (cmd.tx_load) begin
      if (!tx_data_phase) begin
        tx_index_q <= tx_index + TX_IDX_W'(1);
      end
      if (tx_data_phase && stream_q) begin
        rec_pos_q <= (rec_pos_q == REC_POS_LAST) ? REC_POS_FIRST : rec_pos_q + REC_POS_W'(1);
      end
    end
  end

  // A flush (CLEAR_FIFO or a memory test) removes every taken record: the
  // record held is dropped, never committed or rewound, and a take in the
  // flush cycle holds nothing. Its bytes already latched still go out.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
    end else if (frame_done || capr.flush) begin
      taken_q <= 1'b0;
    end else if (rec_load) begin
      taken_q <= capr.head_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resp_q <= '0;
    end else if (cmd_byte) begin
      resp_q <= cmd_response;
    end else if (rec_load) begin
      resp_q <= {rec_payload, (RESP_W - PAYLOAD_W)'(0)};
    end else if (resp_shift) begin
      resp_q <= {resp_q[RESP_W-BYTE_W-1:0], BYTE_ZERO};
    end else if (rd_wait_q && prog.rd_valid) begin
      resp_q[RESP_W-1-:PROG_WIDTH] <= prog.rd_data;
    end
  end

endmodule
