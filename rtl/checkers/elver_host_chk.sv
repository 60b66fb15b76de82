// Host controller checker: no program access while running, under memory
// test or in a RUN cycle, every command acts only on the complete last byte
// of its own frame, and a flush leaves the streamer no taken record
// (specification sections 12 and 17). Bound into elver_host_ctrl; reads its
// ports.
module elver_host_chk
  import elver_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         cmd_frame_start,
    input logic         cmd_rx_valid,
    input logic   [7:0] cmd_rx_byte,
    input logic         cmd_frame_end,
    input logic         cmd_frame_error,
    input logic         prog_wr_en,
    input logic         prog_rd_req,
    input logic         ctrl_run,
    input logic         ctrl_abort,
    input logic         ctrl_clear_flags,
    input logic         ctrl_run_ok,
    input state_e       ctrl_state,
    input logic         ctrl_mem_test,
    input logic         time_load,
    input logic         capr_clear_fifo,
    input logic         capr_take,
    input logic         capr_commit,
    input logic         capr_rewind,
    input logic         capr_flush
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned INDEX_W = 3;
  localparam logic [INDEX_W-1:0] INDEX_MAX = 3'd7;
  localparam logic [INDEX_W-1:0] INDEX_ADDR = 3'd1;
  localparam logic [INDEX_W-1:0] INDEX_WRITE_ACT = 3'd4;
  localparam logic [INDEX_W-1:0] INDEX_TIME_ACT = 3'd6;

  // Reference frame decoding: byte 0 is the command, the index counts the
  // bytes received in this frame; a frame end or error closes the frame
  // after its own cycle's byte.
  logic               frame_done;
  logic [INDEX_W-1:0] index_q;
  logic [ BYTE_W-1:0] cmd_q;
  logic [ BYTE_W-1:0] addr_q;
  assign frame_done = cmd_frame_end || cmd_frame_error;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || cmd_frame_start || frame_done) begin
      index_q <= '0;
      cmd_q   <= CMD_NOP;
      addr_q  <= '0;
    end else if (cmd_rx_valid) begin
      if (index_q != INDEX_MAX) begin
        index_q <= index_q + INDEX_W'(1);
      end
      if (index_q == '0) begin
        cmd_q <= cmd_rx_byte;
      end
      if (index_q == INDEX_ADDR) begin
        addr_q <= cmd_rx_byte;
      end
    end
  end

  logic running;
  logic cmd_byte;
  logic write_act;
  logic read_act;
  logic time_act;
  logic write_go;
  logic read_go;
  assign running   = ctrl_state == ST_RUNNING;
  assign cmd_byte  = cmd_rx_valid && (index_q == '0);
  assign write_act = cmd_rx_valid && (index_q == INDEX_WRITE_ACT) && (cmd_q == CMD_WRITE_WORD);
  assign read_act  = cmd_rx_valid && (index_q == INDEX_ADDR) && (cmd_q == CMD_READ_WORD);
  assign time_act  = cmd_rx_valid && (index_q == INDEX_TIME_ACT) && (cmd_q == CMD_LOAD_TIME);
  // Refused while running or under memory test; an address of 64 or more is
  // refused too.
  assign write_go  = write_act && !running && !ctrl_mem_test && (32'(addr_q) < PROG_DEPTH);
  assign read_go   = read_act && !running && !ctrl_mem_test && (32'(cmd_rx_byte) < PROG_DEPTH);

  // Cycles since reset or the last program access, saturating: the fetch
  // unit needs a RUN at least three cycles after an access.
  localparam int unsigned QUIET_W = 3;
  logic [QUIET_W-1:0] quiet_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || prog_wr_en || prog_rd_req) begin
      quiet_q <= '0;
    end else if (quiet_q != '1) begin
      quiet_q <= quiet_q + QUIET_W'(1);
    end
  end

  // Program access requests leave from flops on the edge after the byte.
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

  // The streamer holds no taken record from reset and from every flush cycle
  // (CLEAR_FIFO or memory test: the flush removes the record it held, and a
  // take in the flush cycle holds nothing) until a take outside a flush cycle
  // (specification, section 12, "Streaming").
  logic no_record_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni || capr_flush) begin
      no_record_q <= 1'b1;
    end else if (capr_take) begin
      no_record_q <= 1'b0;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ------------------------------------------------ program access

  a_host_no_write_running :
  assert property (!(prog_wr_en && running))
  else $error("program write reaches the memory while running");

  a_host_no_read_running :
  assert property (!(prog_rd_req && running))
  else $error("program read reaches the fetch unit while running");

  a_host_no_access_at_run :
  assert property (!((prog_wr_en || prog_rd_req) && ctrl_run))
  else $error("program access in the cycle RUN is decoded");

  a_host_no_write_and_read :
  assert property (!(prog_wr_en && prog_rd_req))
  else $error("program write and read in the same cycle");

  a_host_run_quiet :
  assert property (ctrl_run |-> (quiet_q == '1))
  else $error("RUN only %0d cycles after a program access", quiet_q);

  // ------------------------------------- commands act on whole frames

  a_host_run_whole :
  assert property (ctrl_run == (cmd_byte && (cmd_rx_byte == CMD_RUN) && ctrl_run_ok && !ctrl_mem_test))
  else $error("RUN not from a complete command byte of its own frame");

  a_host_abort_whole :
  assert property (ctrl_abort == (cmd_byte && (cmd_rx_byte == CMD_ABORT)))
  else $error("ABORT not from a complete command byte of its own frame");

  a_host_clear_flags_whole :
  assert property (ctrl_clear_flags == (cmd_byte && (cmd_rx_byte == CMD_CLEAR_FLAGS)))
  else $error("CLEAR_FLAGS not from a complete command byte of its own frame");

  a_host_clear_fifo_whole :
  assert property (capr_clear_fifo == (cmd_byte && (cmd_rx_byte == CMD_CLEAR_FIFO)))
  else $error("CLEAR_FIFO not from a complete command byte of its own frame");

  a_host_time_whole :
  assert property (time_load == time_act)
  else $error("time load not on byte 6 of a LOAD_TIME frame");

  a_host_write_whole :
  assert property (prog_wr_en == write_go_q)
  else $error("program write not on the edge after byte 4 of a WRITE_WORD frame");

  a_host_read_whole :
  assert property (prog_rd_req == read_go_q)
  else $error("program read not on the edge after byte 1 of a READ_WORD frame");

  // -------------------------------------------- streaming and flush

  // A record removed by a flush is neither committed nor rewound later.
  a_host_flush_no_commit :
  assert property (capr_commit |-> !no_record_q)
  else $error("stream commit with no record taken since the last flush");

  a_host_flush_no_rewind :
  assert property (capr_rewind |-> !no_record_q)
  else $error("stream rewind with no record taken since the last flush");

  // ---------------------------------------------------------- covers

  c_host_write_refused :
  cover property (write_act && running);

  c_host_run_refused :
  cover property (cmd_byte && (cmd_rx_byte == CMD_RUN) && !ctrl_run_ok);

  c_host_write_cut :
  cover property (cmd_frame_error && (cmd_q == CMD_WRITE_WORD) && (index_q == INDEX_WRITE_ACT));

  c_host_flush_held :
  cover property (capr_flush && !no_record_q);

endmodule
