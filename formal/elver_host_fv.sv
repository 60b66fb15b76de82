// Formal harness: host port behind free SPI pins and a free memory test. No
// program access reaches the fetch unit while running, under memory test or
// in a RUN cycle; a CS release mid-byte delivers no byte and starts no
// command; every command acts only when its last byte is complete, within one
// frame; the streamer commits or rewinds only a record it holds, and a flush
// leaves it none.
module elver_host_fv
  import elver_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    spi_sck_i,
    input logic                    spi_cs_ni,
    input logic                    spi_mosi_i,
    input logic                    trig_i,
    input logic                    instr_valid,
    input instr_t                  instr_word,
    input logic   [     SRC_W-1:0] adc_cur_src,
    input logic                    adc_sample_valid,
    input logic   [  SAMPLE_W-1:0] adc_sample_data,
    input logic                    dac_busy,
    input logic   [  COARSE_W-1:0] time_coarse,
    input logic   [    FINE_W-1:0] time_fine,
    input logic   [   PRESC_W-1:0] time_presc,
    input logic                    prog_rd_valid,
    input logic   [PROG_WIDTH-1:0] prog_rd_data,
    input logic                    capr_head_valid,
    input logic   [     REC_W-1:0] capr_head_record,
    input logic   [           6:0] capr_level,
    input logic                    capr_overflow,
    input logic   [   COUNT_W-1:0] capr_dropped_count,
    input logic                    capr_pending,
    // A memory test in this cycle (specification, section 17): the FIFO's
    // flush and the core's memory test, as elver_core wires them.
    input logic                    mem_test_i
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BIT_CNT_W = 3;
  localparam logic [BIT_CNT_W-1:0] BIT_LAST = 3'd7;
  localparam int unsigned INDEX_W = 3;
  localparam logic [INDEX_W-1:0] INDEX_MAX = 3'd7;
  localparam logic [INDEX_W-1:0] INDEX_ADDR = 3'd1;
  localparam logic [INDEX_W-1:0] INDEX_WRITE_ACT = 3'd4;
  localparam logic [INDEX_W-1:0] INDEX_TIME_ACT = 3'd6;
  // Synchronizer lanes as the SPI slave orders them; idle bus SCK 0, CS_n 1.
  localparam int unsigned PIN_SCK = 0;
  localparam int unsigned PIN_CS_N = 1;
  localparam int unsigned PIN_MOSI = 2;
  localparam logic [2:0] PIN_IDLE = 3'b010;

  logic spi_miso_o;
  logic spi_miso_oe_o;
  logic running_o;
  logic error_o;
  logic fail_o;
  logic dac_cal_en_o;

  elver_cmd_if cmd_bus ();
  elver_prog_if prog_bus ();
  elver_ctrl_if ctrl_bus ();
  elver_time_if time_bus ();
  elver_capr_if capr_bus ();
  elver_instr_if instr_bus ();
  elver_adc_if adc_bus ();
  elver_dac_if dac_bus ();
  elver_push_if push_bus ();

  assign prog_bus.rd_valid      = prog_rd_valid;
  assign prog_bus.rd_data       = prog_rd_data;
  assign time_bus.coarse        = time_coarse;
  assign time_bus.fine          = time_fine;
  assign time_bus.presc         = time_presc;
  // No time-load port here.
  assign time_bus.port_loaded   = 1'b0;
  assign capr_bus.head_valid    = capr_head_valid;
  assign capr_bus.head_record   = capr_head_record;
  assign capr_bus.level         = capr_level;
  assign capr_bus.overflow      = capr_overflow;
  assign capr_bus.dropped_count = capr_dropped_count;
  assign capr_bus.pending       = capr_pending;
  // The FIFO is cleared by CLEAR_FIFO or by a memory test in any cycle
  // (section 17: the FIFO is held empty as by a CLEAR_FIFO).
  assign capr_bus.flush         = capr_bus.clear_fifo || mem_test_i;
  assign instr_bus.valid        = instr_valid;
  assign instr_bus.instr        = instr_word;
  assign adc_bus.cur_src        = adc_cur_src;
  assign adc_bus.sample_valid   = adc_sample_valid;
  assign adc_bus.sample_data    = adc_sample_data;
  assign dac_bus.busy           = dac_busy;

  // Outputs that no property here reads; the instances stay complete.
  logic unused_outputs;
  assign unused_outputs = ^{spi_miso_o, spi_miso_oe_o, running_o, error_o, fail_o, dac_cal_en_o,
      cmd_bus.refused, prog_bus.wr_addr, prog_bus.wr_data, prog_bus.rd_addr, time_bus.load_coarse,
      time_bus.load_fine, capr_bus.take, capr_bus.commit, capr_bus.rewind, capr_bus.clear_flags,
      instr_bus.issue, instr_bus.flush, adc_bus.sel_req, adc_bus.sel_src, adc_bus.sample_req,
      adc_bus.safe, dac_bus.start, dac_bus.data, dac_bus.safe, push_bus.push,
      push_bus.pair_first, push_bus.pair_second, push_bus.tag, push_bus.payload,
      ctrl_bus.err_code, ctrl_bus.err_pc, ctrl_bus.fail_flag, ctrl_bus.late_flag,
      ctrl_bus.trig_timeout_flag, ctrl_bus.fail_count, ctrl_bus.first_fail_valid,
      ctrl_bus.first_fail_pc};

  elver_spi_slave u_spi_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .spi_sck_i    (spi_sck_i),
      .spi_cs_ni    (spi_cs_ni),
      .spi_mosi_i   (spi_mosi_i),
      .spi_miso_o   (spi_miso_o),
      .spi_miso_oe_o(spi_miso_oe_o),
      .cmd          (cmd_bus.front)
  );

  elver_host_ctrl u_host_ctrl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (cmd_bus.host),
      .prog  (prog_bus.host),
      .ctrl  (ctrl_bus.host),
      .tbase (time_bus.host),
      .capr  (capr_bus.reader)
  );

  // The run state comes from the real execute stage, with a free
  // instruction stream, trigger, time and peripheral feedback.
  elver_seq_exec u_seq_exec (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .trig_i      (trig_i),
      .ext_stop_i  (1'b0),
      .mem_test_i  (mem_test_i),
      .instr       (instr_bus.exec),
      .ctrl        (ctrl_bus.core),
      .adc         (adc_bus.ctrl),
      .dac         (dac_bus.ctrl),
      .tbase       (time_bus.user),
      .push        (push_bus.src),
      .running_o   (running_o),
      .error_o     (error_o),
      .fail_o      (fail_o),
      .dac_cal_en_o(dac_cal_en_o)
  );

  // ------------------------------------------------------ SPI reference
  // Written from the specification, section 12 (SPI): the pins through a
  // two-flop synchronizer, a detected SCK rise with CS_n low (not in the
  // cycle of the CS_n fall) is a bit, eight bits make a byte presented in
  // the next cycle, and a CS_n rise after one to seven bits is a framing
  // error.
  logic [2:0] pins_sync;
  elver_sync #(
      .WIDTH      (3),
      .RESET_VALUE(PIN_IDLE)
  ) u_ref_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({spi_mosi_i, spi_cs_ni, spi_sck_i}),
      .q_o   (pins_sync)
  );

  logic                 sck_prev_q;
  logic                 cs_n_prev_q;
  logic [BIT_CNT_W-1:0] bits_q;
  logic                 byte_done_q;
  logic                 sck_rise;
  logic                 cs_fall;
  logic                 cs_rise;
  logic                 bit_seen;
  logic                 byte_done;
  assign sck_rise  = pins_sync[PIN_SCK] && !sck_prev_q;
  assign cs_fall   = !pins_sync[PIN_CS_N] && cs_n_prev_q;
  assign cs_rise   = pins_sync[PIN_CS_N] && !cs_n_prev_q;
  assign bit_seen  = sck_rise && !pins_sync[PIN_CS_N] && !cs_fall;
  assign byte_done = bit_seen && (bits_q == BIT_LAST);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sck_prev_q  <= PIN_IDLE[PIN_SCK];
      cs_n_prev_q <= PIN_IDLE[PIN_CS_N];
      bits_q      <= '0;
      byte_done_q <= 1'b0;
    end else begin
      sck_prev_q  <= pins_sync[PIN_SCK];
      cs_n_prev_q <= pins_sync[PIN_CS_N];
      byte_done_q <= byte_done;
      if (cs_fall || cs_rise) begin
        bits_q <= '0;
      end else if (bit_seen) begin
        bits_q <= bits_q + BIT_CNT_W'(1);
      end
    end
  end

  // A CS release mid-byte, until the next frame starts.
  logic released_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_bus.frame_start) begin
      released_q <= 1'b0;
    end else if (cmd_bus.frame_error) begin
      released_q <= 1'b1;
    end
  end

  // -------------------------------------------------- frame reference
  // Section 12 (Commands): byte 0 of a frame is the command; a command acts
  // in the byte cycle of its "acts" byte, within the same frame.
  logic               frame_done;
  logic [INDEX_W-1:0] index_q;
  logic [ BYTE_W-1:0] cmd_q;
  logic [ BYTE_W-1:0] addr_q;
  assign frame_done = cmd_bus.frame_end || cmd_bus.frame_error;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_bus.frame_start || frame_done) begin
      index_q <= '0;
      cmd_q   <= CMD_NOP;
      addr_q  <= '0;
    end else if (cmd_bus.rx_valid) begin
      if (index_q != INDEX_MAX) begin
        index_q <= index_q + INDEX_W'(1);
      end
      if (index_q == '0) begin
        cmd_q <= cmd_bus.rx_byte;
      end
      if (index_q == INDEX_ADDR) begin
        addr_q <= cmd_bus.rx_byte;
      end
    end
  end

  logic running;
  logic cmd_byte;
  logic run_act;
  logic abort_act;
  logic clear_flags_act;
  logic clear_fifo_act;
  logic write_act;
  logic read_act;
  logic time_act;
  logic write_go;
  logic read_go;
  assign running = ctrl_bus.state == ST_RUNNING;
  // Section 12: under memory test RUN, WRITE_WORD and READ_WORD are refused
  // exactly as while running.
  logic prog_blocked;
  assign prog_blocked = running || mem_test_i;
  assign cmd_byte = cmd_bus.rx_valid && (index_q == '0);
  assign run_act = cmd_byte && (cmd_bus.rx_byte == CMD_RUN);
  assign abort_act = cmd_byte && (cmd_bus.rx_byte == CMD_ABORT);
  assign clear_flags_act = cmd_byte && (cmd_bus.rx_byte == CMD_CLEAR_FLAGS);
  assign clear_fifo_act = cmd_byte && (cmd_bus.rx_byte == CMD_CLEAR_FIFO);
  assign write_act = cmd_bus.rx_valid && (index_q == INDEX_WRITE_ACT) && (cmd_q == CMD_WRITE_WORD);
  assign read_act = cmd_bus.rx_valid && (index_q == INDEX_ADDR) && (cmd_q == CMD_READ_WORD);
  assign time_act = cmd_bus.rx_valid && (index_q == INDEX_TIME_ACT) && (cmd_q == CMD_LOAD_TIME);
  // Refused while running or under memory test; an address of 64 or more is
  // refused too.
  assign write_go = write_act && !prog_blocked && (32'(addr_q) < PROG_DEPTH);
  assign read_go = read_act && !prog_blocked && (32'(cmd_bus.rx_byte) < PROG_DEPTH);

  logic write_go_q;
  logic read_go_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_go_q <= 1'b0;
      read_go_q  <= 1'b0;
    end else begin
      write_go_q <= write_go;
      read_go_q  <= read_go;
    end
  end

  // Which multi-byte command the host controller still waits for.
  logic pend_write;
  logic pend_read;
  logic pend_time;
  assign pend_write = (cmd_q == CMD_WRITE_WORD) && (index_q != '0) && (index_q <= INDEX_WRITE_ACT);
  assign pend_read  = (cmd_q == CMD_READ_WORD) && (index_q == INDEX_ADDR);
  assign pend_time  = (cmd_q == CMD_LOAD_TIME) && (index_q != '0) && (index_q <= INDEX_TIME_ACT);

  // Cycles since reset or the last program access, saturating: the fetch
  // unit's proof assumes that a RUN comes at least three cycles later.
  localparam int unsigned QUIET_W = 3;
  logic [QUIET_W-1:0] quiet_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || prog_bus.wr_en || prog_bus.rd_req) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + QUIET_W'(1);
    end
  end

  // ------------------------------------------------ read-side reference
  // Section 12 (Streaming), with sections 8 and 17: the streamer holds at
  // most one taken record. A take of a valid head outside a flush holds it;
  // its commit, or the rewind when the frame ends, releases it; a flush
  // (CLEAR_FIFO or a cycle of memory test) removes it, and a take in a flush
  // cycle holds nothing. A rewind wins over a take of its cycle (read rules
  // of the capture read port).
  logic flush;
  logic take_held;
  logic held_q;
  assign flush     = capr_bus.flush;
  assign take_held = capr_bus.take && capr_head_valid && !flush;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush || capr_bus.rewind) begin
      held_q <= 1'b0;
    end else if (take_held) begin
      held_q <= 1'b1;
    end else if (capr_bus.commit) begin
      held_q <= 1'b0;
    end
  end

  // A flush that removed a held record, until the frame ends: the cover of a
  // take after it in the same STREAM frame.
  logic flushed_held_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || frame_done) begin
      flushed_held_q <= 1'b0;
    end else if (flush && held_q) begin
      flushed_held_q <= 1'b1;
    end
  end

  // WRITE_WORD's address byte as it moves up the payload shifter.
  logic [PROG_WIDTH-1:0] pay_word;
  logic [    BYTE_W-1:0] pay_addr;
  assign pay_word = u_host_ctrl.pay_q[PROG_WIDTH-1:0];
  always_comb begin
    case (index_q)
      3'd2: pay_addr = pay_word[BYTE_W-1:0];
      3'd3: pay_addr = pay_word[2*BYTE_W-1:BYTE_W];
      3'd4: pay_addr = pay_word[3*BYTE_W-1:2*BYTE_W];
      default: pay_addr = addr_q;
    endcase
  end

  // The solver's first state is arbitrary; the first cycle is a reset cycle
  // and states before its edge are not reachable ones.
  /* verilator lint_off PROCASSINIT */
  logic first_cycle_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end else begin
      // No program access while running, nor in the cycle RUN is decoded.
      a_no_write_running : assert (!(prog_bus.wr_en && running));
      a_no_read_running : assert (!(prog_bus.rd_req && running));
      a_no_access_at_run : assert (!((prog_bus.wr_en || prog_bus.rd_req) && ctrl_bus.run));
      a_no_write_and_read : assert (!(prog_bus.wr_en && prog_bus.rd_req));
      a_run_quiet : assert (!ctrl_bus.run || (quiet_q == '1));
      // A CS release mid-byte: a framing error, and no byte until a new frame.
      a_byte_after_eight_bits : assert (cmd_bus.rx_valid == byte_done_q);
      a_release_mid_byte : assert (cmd_bus.frame_error == (cs_rise && (bits_q != '0)));
      a_release_at_boundary : assert (cmd_bus.frame_end == (cs_rise && (bits_q == '0)));
      a_no_byte_after_release : assert (!(released_q && cmd_bus.rx_valid));
      // Every command acts only on its complete last byte, in one frame.
      a_run_whole : assert (ctrl_bus.run == (run_act && ctrl_bus.run_ok && !mem_test_i));
      a_abort_whole : assert (ctrl_bus.abort == abort_act);
      a_clear_flags_whole : assert (ctrl_bus.clear_flags == clear_flags_act);
      a_clear_fifo_whole : assert (capr_bus.clear_fifo == clear_fifo_act);
      a_time_whole : assert (time_bus.load == time_act);
      a_write_whole : assert (prog_bus.wr_en == write_go_q);
      a_read_whole : assert (prog_bus.rd_req == read_go_q);
      // Read side: a commit or a rewind only of a record held, taken outside
      // a flush; one record held at a time; a frame that ends holding one
      // rewinds it (in a flush cycle the flush has removed it already).
      a_commit_held : assert (!capr_bus.commit || held_q);
      a_rewind_held : assert (!capr_bus.rewind || held_q);
      a_take_one_held : assert (!(take_held && held_q && !capr_bus.commit));
      a_rewind_at_end : assert (!(frame_done && held_q && !flush) || capr_bus.rewind);
      // Invariants that make the proof inductive: the unit's bit count,
      // edge flops and frame decoding agree with the references.
      a_released_cs_high : assert (!released_q || (cs_n_prev_q && !byte_done_q));
      a_ref_sync : assert (pins_sync == u_spi_slave.pins_sync);
      a_ref_sck_prev : assert (sck_prev_q == u_spi_slave.sck_prev_q);
      a_ref_cs_prev : assert (cs_n_prev_q == u_spi_slave.cs_n_prev_q);
      a_ref_bits : assert (bits_q == u_spi_slave.bit_count_q);
      a_ref_index : assert (index_q == u_host_ctrl.rx_index_q);
      a_ref_pend_write : assert (pend_write == u_host_ctrl.pend_write_q);
      a_ref_pend_read : assert (pend_read == u_host_ctrl.pend_read_q);
      a_ref_write_addr : assert (!pend_write || (pay_addr == addr_q));
      a_ref_pend_time : assert (pend_time == u_host_ctrl.pend_time_q);
      a_ref_taken : assert (held_q == u_host_ctrl.taken_q);
      // Reachability of the antecedents, for the cover task.
      c_release_mid_byte : cover (cmd_bus.frame_error && (bits_q == 3'd7));
      c_release_then_byte :
      cover (cmd_bus.rx_valid && (index_q == '0) && (cmd_q == CMD_NOP) && u_host_ctrl.framing_q);
      c_write : cover (prog_bus.wr_en);
      c_write_refused : cover (write_act && running);
      c_run : cover (ctrl_bus.run);
      c_run_refused : cover (run_act && !ctrl_bus.run_ok);
      c_flush_held : cover (mem_test_i && !capr_bus.clear_fifo && held_q);
      c_take_after_flush : cover (take_held && flushed_held_q);
    end
  end

endmodule
