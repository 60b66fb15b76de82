// Drain engine: register block to control unit. Configuration and action
// pulses one way (pulses in the APB access cycle, so they act on the edge
// that ends it), status, counters and event pulses the other.
interface elver_drain_cfg_if;
  import elver_drain_pkg::*;
  logic              en;
  logic              owner_req;
  logic              flush_req;
  logic              err_clr;
  logic [IDLE_W-1:0] idle_time;
  logic [BASE_W-1:0] ring_base;
  logic [SIZE_W-1:0] ring_size;
  logic              ring_reset;  // RING_BASE or RING_SIZE written
  logic              rd_wrap;
  logic [ IDX_W-1:0] rd_idx;
  logic              seq_load;
  logic [ SEQ_W-1:0] seq_value;

  logic              busy;
  logic              full;
  logic              error;
  logic              flush_pend;
  logic [WORD_W-1:0] err_addr;
  logic [ SEQ_W-1:0] seq_next;
  logic [WORD_W-1:0] written;
  logic              wr_wrap;
  logic [ IDX_W-1:0] wr_idx;
  logic [ LVL_W-1:0] level;
  logic              ev_error;  // a data phase ends with ERROR this cycle
  logic              ev_flush_done;

  modport regs(
      output en,
      output owner_req,
      output flush_req,
      output err_clr,
      output idle_time,
      output ring_base,
      output ring_size,
      output ring_reset,
      output rd_wrap,
      output rd_idx,
      output seq_load,
      output seq_value,
      input busy,
      input full,
      input error,
      input flush_pend,
      input err_addr,
      input seq_next,
      input written,
      input wr_wrap,
      input wr_idx,
      input level,
      input ev_error,
      input ev_flush_done
  );

  modport ctrl(
      input en,
      input owner_req,
      input flush_req,
      input err_clr,
      input idle_time,
      input ring_base,
      input ring_size,
      input ring_reset,
      input rd_wrap,
      input rd_idx,
      input seq_load,
      input seq_value,
      output busy,
      output full,
      output error,
      output flush_pend,
      output err_addr,
      output seq_next,
      output written,
      output wr_wrap,
      output wr_idx,
      output level,
      output ev_error,
      output ev_flush_done
  );
endinterface
