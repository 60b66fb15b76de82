// Unit bench of the AHB burst drain engine, from the drain engine
// specification: capture FIFO model, AHB slave memory and arbiter, APB
// driver, and a cycle reference of collection, transactions, the AHB master,
// registers and interrupts, compared with elver_drain_top in every cycle.
module tb_drain;

  // Readings of the drain engine specification where it leaves a choice
  // (each one a question to the page):
  // - "no commit or rewind outstanding" (start, flush done) holds in a cycle
  //   with cap_commit_o and cap_rewind_o low and no commit still due.
  // - A flush is requested while EN = 1 whatever STATUS.ERROR is; EN = 0 in a
  //   cycle cancels it on the next edge, an ERROR response on its end edge,
  //   and a flush completes only in a cycle with EN = 1.
  // - PRDATA of a failing read is not compared (the page fixes PSLVERR only).
  // - The arbiter keeps HGRANT on RETRY, withholds it 2 .. 12 cycles after a
  //   SPLIT (the slave's unsplit) and may remove it mid-burst although HLOCK
  //   is high (section 7, grant loss); another master's data phase may hold
  //   HREADY low only while the address bus is not the engine's.
  // The bench's own resets last four cycles; a reset in operation lasts one
  // to five cycles (one: a reset acts on the first edge it is sampled). It
  // resets the capture FIFO model with the engine, as rst_ni resets the core
  // in the system top; the reference restarts from the reset state of
  // section 2 and the register reset values of section 3.

  // ------------------------------------------------------------ constants
  localparam int unsigned CLK_HALF_PS = 10_172;
  localparam real CLK_NS = 20.345;
  localparam int unsigned SEED = 32'h0d4a_1e01;
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned REPORTS_PER_KIND = 4;

  // Sequencer specification, section 8 (records and FIFO).
  localparam int unsigned CAP_DEPTH = 64;
  localparam int unsigned VISIBLE_DELAY = 2;
  localparam int unsigned COUNT_MAX = 16'hffff;
  localparam logic [3:0] TAG_TS_COARSE = 4'd12;
  localparam logic [3:0] TAG_TS_FINE = 4'd13;
  localparam int unsigned NUM_SOURCE_TAGS = 12;

  // Drain engine specification, section 3 (registers).
  localparam logic [11:0] REG_CTRL = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h004;
  localparam logic [11:0] REG_IDLE_TIME = 12'h008;
  localparam logic [11:0] REG_IRQ_EN = 12'h00C;
  localparam logic [11:0] REG_IRQ_THRESH = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_RING_BASE = 12'h018;
  localparam logic [11:0] REG_RING_SIZE = 12'h01C;
  localparam logic [11:0] REG_RING_WR = 12'h020;
  localparam logic [11:0] REG_RING_RD = 12'h024;
  localparam logic [11:0] REG_RING_LEVEL = 12'h028;
  localparam logic [11:0] REG_SEQ = 12'h02C;
  localparam logic [11:0] REG_WRITTEN = 12'h030;
  localparam logic [11:0] REG_ERR_ADDR = 12'h034;
  localparam logic [11:0] REG_FIFO_STAT = 12'h038;
  localparam logic [31:0] CTRL_EN = 32'h1;
  localparam logic [31:0] CTRL_OWNER = 32'h2;
  localparam logic [31:0] CTRL_FLUSH = 32'h4;
  localparam logic [31:0] CTRL_ERR_CLR = 32'h8;
  localparam logic [2:0] IRQ_LEVEL = 3'b001;
  localparam logic [2:0] IRQ_ERROR = 3'b010;
  localparam logic [2:0] IRQ_FLUSH_DONE = 3'b100;
  localparam logic [15:0] IDLE_TIME_RESET = 16'h0100;
  localparam int unsigned RECORDS_PER_BURST = 8;
  localparam int unsigned SEQ_MOD = 1 << 24;

  // AMBA 2 AHB codes.
  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;
  localparam logic [2:0] BURST_SINGLE = 3'b000;
  localparam logic [2:0] BURST_INCR = 3'b001;
  localparam logic [2:0] BURST_INCR16 = 3'b111;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_ERROR = 2'b01;
  localparam logic [1:0] RESP_RETRY = 2'b10;
  localparam logic [1:0] RESP_SPLIT = 2'b11;

  typedef enum int {
    BUS_IDLE,
    BUS_ARB,
    BUS_CTRL,
    BUS_DATA
  } bus_state_e;

  // ------------------------------------------------------------ the DUT
  logic clk = 1'b0;
  logic rst_n;
  logic hbusreq, hlock, hgrant, hwrite, hready;
  logic [1:0] htrans, hresp;
  logic [2:0] hburst, hsize;
  logic [31:0] haddr, hwdata;
  logic [3:0] hprot;
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic irq;
  logic cap_head_valid, cap_take, cap_commit, cap_rewind, cap_overflow, cap_flush;
  logic [39:0] cap_head_record;
  logic [ 6:0] cap_level;
  logic [15:0] cap_dropped;
  logic seq_running, drain_owner, drain_req;

  elver_drain_top dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .ahb_hbusreq_o      (hbusreq),
      .ahb_hlock_o        (hlock),
      .ahb_hgrant_i       (hgrant),
      .ahb_htrans_o       (htrans),
      .ahb_hburst_o       (hburst),
      .ahb_hsize_o        (hsize),
      .ahb_haddr_o        (haddr),
      .ahb_hwrite_o       (hwrite),
      .ahb_hwdata_o       (hwdata),
      .ahb_hprot_o        (hprot),
      .ahb_hready_i       (hready),
      .ahb_hresp_i        (hresp),
      .apb_psel_i         (psel),
      .apb_penable_i      (penable),
      .apb_pwrite_i       (pwrite),
      .apb_paddr_i        (paddr),
      .apb_pwdata_i       (pwdata),
      .apb_prdata_o       (prdata),
      .apb_pready_o       (pready),
      .apb_pslverr_o      (pslverr),
      .irq_o              (irq),
      .cap_head_valid_i   (cap_head_valid),
      .cap_head_record_i  (cap_head_record),
      .cap_take_o         (cap_take),
      .cap_commit_o       (cap_commit),
      .cap_rewind_o       (cap_rewind),
      .cap_level_i        (cap_level),
      .cap_overflow_i     (cap_overflow),
      .cap_dropped_count_i(cap_dropped),
      .cap_flush_i        (cap_flush),
      .seq_running_i      (seq_running),
      .drain_owner_i      (drain_owner),
      .drain_req_o        (drain_req)
  );

  always #(CLK_HALF_PS) clk = ~clk;

  // ------------------------------------------------------ configuration
  // Set by the test sequence; read by the environment every cycle.
  bit cfg_rst = 1'b1;
  // Resets in operation, aimed at a state of the reference or at random:
  // the kind to aim at, the cycles of reset left, and the resets so far.
  typedef enum int {
    AIM_NONE,
    AIM_ARB,
    AIM_MID_BURST,
    AIM_RESP_FIRST,
    AIM_RESP_SECOND,
    AIM_FLUSH,
    AIM_RANDOM
  } reset_aim_e;
  reset_aim_e reset_aim = AIM_NONE;
  int unsigned aim_random_pm = 0;
  int unsigned aim_rst_left = 0;
  int unsigned reset_epoch = 0;
  longint unsigned reset_lost_records = 0;
  int cfg_src_mode = 0;  // 0 off, 1 every cfg_src_period cycles, 2 random
  int unsigned cfg_src_period = 17;
  int unsigned cfg_src_pm = 0;  // random mode: push chance per mille
  int unsigned cfg_pair_pm = 0;  // share of pushes that are TSTAMP pairs
  int unsigned cfg_src_left = 0;  // pushes left (0: unlimited)
  int cfg_ws_fixed = 0;  // wait states per beat; -1: random to cfg_ws_max
  int unsigned cfg_ws_max = 0;
  int unsigned cfg_retry_pm = 0, cfg_split_pm = 0, cfg_error_pm = 0;
  int cfg_grant_fixed = 0;  // cycles of HBUSREQ before HGRANT; -1: random
  int unsigned cfg_grant_max = 3;
  int unsigned cfg_loss_pm = 0;  // grant removed in a cycle of a burst
  int unsigned cfg_foreign_pm = 0;  // HREADY low in another master's data phase
  // Non-OKAY responses given in one cycle (HREADY high), breaking the
  // two-cycle rule (drain engine specification, section 7, last rules).
  int unsigned cfg_break_pm = 0;
  bit cfg_park = 1'b0;
  bit cfg_seq_running = 1'b0;
  bit cfg_host_reader = 1'b0;
  bit req_clear = 1'b0;  // one-cycle FIFO clear, taken by the environment
  bit clear_on_start = 1'b0;  // one clear in the next transaction's start cycle
  // One CTRL write (EN, OWNER, ERR_CLR) whose setup phase is the first cycle
  // of the next two-cycle ERROR response, so that its access phase is the
  // second one.
  bit err_clr_on_error = 1'b0;
  // One CTRL write (OWNER, EN 0) whose setup phase is the cycle before the
  // last commit of a transaction ending while a flush is pending, so that EN
  // is 0 in the first cycle in which the flush could complete.
  bit en_off_on_flush_done = 1'b0;
  longint unsigned hook_cycle = 0;
  int unsigned hook_apb_id = 0;
  // One directed response: the inject_after-th next data phase gets it.
  int inject_after = -1;
  logic [1:0] inject_resp = RESP_OKAY;

  // ---------------------------------------------------------- counters
  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  int unsigned kind_count[string];
  longint unsigned id_counter = 0;
  int unsigned seen[string];

  // +no_ref turns the reference and scoreboard off, leaving the environment
  // and the bound protocol checkers (to measure what the checkers catch).
  bit no_ref = 1'b0;

  function automatic void mismatch(string kind, string text);
    if (no_ref) return;
    mismatches++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= REPORTS_PER_KIND)
      $display("FAIL tb_drain: cycle %0d %s: %s", cycle, kind, text);
  endfunction

  function automatic void saw(string what);
    if (!seen.exists(what)) seen[what] = 0;
    seen[what]++;
  endfunction

  // ------------------------------------------------- capture FIFO model
  // Sequencer specification, section 8: committed occupancy, drop-newest,
  // TSTAMP pairs, first-word-fall-through head, take, commit, rewind, clear.
  typedef struct {
    logic [39:0] rec;
    longint unsigned push_cycle;
  } fifo_entry_t;
  fifo_entry_t fifo_q[$];
  int unsigned fifo_taken = 0;
  bit fifo_overflow = 1'b0;
  int unsigned fifo_dropped = 0;
  bit fifo_drop_mark = 1'b0;
  int fifo_pair = 0;  // 0 none, 1 accepted, 2 dropped, 3 discarded
  int unsigned fifo_max_level = 0;
  longint unsigned accepted_pushes = 0, drain_commits = 0, host_commits = 0;
  // Owner switch (0 host, 1 drain) and the host streamer's state.
  bit owner_q = 1'b0;
  int unsigned host_taken = 0;
  int unsigned host_hold = 0;

  function automatic bit fifo_raw_head_valid();
    return fifo_taken < fifo_q.size() && fifo_q[fifo_taken].push_cycle + VISIBLE_DELAY <= cycle;
  endfunction

  function automatic void fifo_reset();
    fifo_q.delete();
    fifo_taken = 0;
    fifo_overflow = 1'b0;
    fifo_dropped = 0;
    fifo_drop_mark = 1'b0;
    fifo_pair = 0;
    owner_q = 1'b0;
    host_taken = 0;
    host_hold = 0;
  endfunction

  function automatic void fifo_count_drop(int unsigned records);
    fifo_overflow  = 1'b1;
    fifo_dropped   = (fifo_dropped + records > COUNT_MAX) ? COUNT_MAX : fifo_dropped + records;
    fifo_drop_mark = 1'b1;
    saw("fifo_drop");
  endfunction

  // ----------------------------------------------- previous-cycle values
  // Everything driven and observed in the cycle before the edge that the
  // environment and the reference process next.
  logic p_rst, p_hbusreq, p_hlock, p_hgrant, p_hready, p_take, p_commit, p_rewind;
  logic [1:0] p_htrans, p_hresp;
  logic [31:0] p_haddr, p_hwdata;
  logic p_head_valid, p_flush, p_drain_owner, p_seq_running, p_drain_req;
  logic [39:0] p_head_record;
  int unsigned p_level;
  bit p_push, p_push_first, p_push_second;
  logic [39:0] p_push_rec;
  bit p_host_take, p_host_commit, p_host_rewind;
  bit p_psel, p_penable;
  // Pushes of the current cycle.
  bit c_push, c_push_first, c_push_second;
  logic [39:0] c_push_rec;
  bit c_host_take, c_host_commit, c_host_rewind;
  bit pair_second_due = 1'b0;
  // The raw FIFO head of the previous cycle (whoever owns the FIFO).
  bit fifo_raw_head_valid_prev = 1'b0;
  longint unsigned fifo_head_push_prev = 0;
  longint unsigned flushed_records = 0;

  function automatic void fifo_edge();
    int unsigned level_now;
    bit commit_now;
    bit take_now;
    bit rewind_now;
    bit dropped_flag;
    level_now  = fifo_q.size();
    commit_now = owner_q ? p_commit : p_host_commit;
    take_now   = owner_q ? p_take : p_host_take;
    rewind_now = owner_q ? p_rewind : p_host_rewind;
    // The owner switch: moves after a cycle with nothing pending and no take.
    if (fifo_taken == 0 && !take_now) begin
      if (owner_q != p_drain_req) saw("owner_switch");
      owner_q = p_drain_req;
    end
    if (p_flush) begin
      flushed_records += fifo_q.size();
      fifo_q.delete();
      fifo_taken = 0;
      host_taken = 0;
      fifo_drop_mark = 1'b0;
      fifo_pair = (p_push && p_push_first) ? 3 : 0;
      return;
    end
    if (commit_now) begin
      if (fifo_taken == 0) begin
        if (p_commit) mismatch("commit", "commit without a taken record");
      end else begin
        void'(fifo_q.pop_front());
        fifo_taken--;
        if (p_commit) drain_commits++;
        else host_commits++;
      end
    end
    if (take_now && fifo_raw_head_valid_prev) fifo_taken++;
    if (rewind_now) fifo_taken = 0;
    if (!p_push) return;
    dropped_flag = 1'b0;
    if (p_push_second) begin
      if (fifo_pair == 1) begin
        fifo_q.push_back('{p_push_rec, cycle - 1});
        accepted_pushes++;
      end
      fifo_pair = 0;
      return;
    end
    if (p_push_first) begin
      if (level_now - (commit_now ? 1 : 0) <= CAP_DEPTH - 2) begin
        fifo_q.push_back('{{p_push_rec[39:35], fifo_drop_mark, p_push_rec[33:0]}, cycle - 1});
        fifo_drop_mark = 1'b0;
        fifo_pair = 1;
        accepted_pushes++;
      end else begin
        fifo_count_drop(2);
        fifo_pair = 2;
      end
      return;
    end
    if (level_now - (commit_now ? 1 : 0) < CAP_DEPTH) begin
      fifo_q.push_back('{{p_push_rec[39:35], fifo_drop_mark, p_push_rec[33:0]}, cycle - 1});
      fifo_drop_mark = 1'b0;
      accepted_pushes++;
    end else begin
      fifo_count_drop(1);
    end
  endfunction

  // ------------------------------------------------ AHB slave and arbiter
  logic [31:0] mem[int unsigned];
  bit slave_dp = 1'b0;  // our data phase on the bus
  logic [31:0] slave_dp_addr;
  int unsigned slave_dp_cycles, slave_dp_wait;
  logic [1:0] slave_dp_resp;
  bit slave_dp_break;
  bit slave_owner = 1'b0;  // address bus ownership, HGRANT at the last HREADY edge
  bit foreign_wait = 1'b0;
  int unsigned arb_req_run = 0;
  int unsigned arb_delay = 0;
  int unsigned arb_split_hold = 0;
  int unsigned arb_loss = 0;
  longint unsigned okay_beats = 0;

  function automatic void slave_reset();
    slave_dp = 1'b0;
    slave_owner = 1'b0;
    foreign_wait = 1'b0;
    arb_req_run = 0;
    arb_delay = 0;
    arb_split_hold = 0;
    arb_loss = 0;
  endfunction

  function automatic int unsigned pick_grant_delay();
    return (cfg_grant_fixed >= 0) ? cfg_grant_fixed : $urandom_range(cfg_grant_max, 0);
  endfunction

  function automatic void slave_edge();
    bit split_end;
    split_end = 1'b0;
    if (p_hready) begin
      bit untracked;
      // An address phase completing with a one-cycle non-OKAY response: the
      // master tracks no response for it, so the slave answers OKAY.
      untracked = slave_dp && p_hresp != RESP_OKAY && slave_dp_break;
      if (slave_dp) begin
        if (p_hresp == RESP_OKAY) begin
          mem_write(slave_dp_addr, p_hwdata);
        end else if (p_hresp == RESP_SPLIT) begin
          split_end = 1'b1;
        end
      end
      slave_dp = p_htrans[1];
      if (slave_dp) begin
        slave_dp_addr   = p_haddr;
        slave_dp_cycles = 0;
        slave_dp_wait   = (cfg_ws_fixed >= 0) ? cfg_ws_fixed : $urandom_range(cfg_ws_max, 0);
        slave_dp_resp   = RESP_OKAY;
        slave_dp_break  = 1'b0;
        if (untracked) begin
          saw("break_overlap");
        end else if (inject_after == 0) begin
          slave_dp_resp = inject_resp;
          inject_after  = -1;
        end else begin
          if (inject_after > 0) inject_after--;
          if ($urandom_range(999, 0) < cfg_error_pm) slave_dp_resp = RESP_ERROR;
          else if ($urandom_range(999, 0) < cfg_retry_pm) slave_dp_resp = RESP_RETRY;
          else if ($urandom_range(999, 0) < cfg_split_pm) slave_dp_resp = RESP_SPLIT;
          slave_dp_break = slave_dp_resp != RESP_OKAY && $urandom_range(999, 0) < cfg_break_pm;
        end
      end
      slave_owner  = p_hgrant;
      foreign_wait = 1'b0;
    end else if (slave_dp) begin
      slave_dp_cycles++;
    end
    // Arbiter: grant after a delay of 0 .. 3 cycles of HBUSREQ (arbitration
    // within 4 cycles), withheld after a SPLIT until the slave's unsplit, and
    // removed for 1 .. 3 cycles at random in a transaction.
    if (p_hbusreq) begin
      arb_req_run++;
    end else begin
      arb_req_run = 0;
      arb_delay   = pick_grant_delay();
    end
    if (arb_split_hold > 0) arb_split_hold--;
    if (split_end) begin
      arb_split_hold = $urandom_range(12, 2);
      saw("split_regrant");
    end
    if (arb_loss > 0) arb_loss--;
    else if (p_hbusreq && p_hgrant && p_htrans[1] && $urandom_range(999, 0) < cfg_loss_pm) begin
      arb_loss = $urandom_range(3, 1);
      saw("grant_loss");
    end
    foreign_wait = !slave_dp && !slave_owner && $urandom_range(999, 0) < cfg_foreign_pm;
  endfunction

  // HREADY and HRESP of the current cycle.
  function automatic void slave_drive();
    if (slave_dp) begin
      if (slave_dp_cycles < slave_dp_wait) begin
        hready = 1'b0;
        hresp  = RESP_OKAY;
      end else if (slave_dp_resp == RESP_OKAY) begin
        hready = 1'b1;
        hresp  = RESP_OKAY;
      end else begin
        // Two-cycle response: HREADY low in the first cycle, high in the
        // second; or, breaking the protocol, high at once.
        hready = slave_dp_break || (slave_dp_cycles > slave_dp_wait);
        hresp  = slave_dp_resp;
      end
    end else begin
      hready = !foreign_wait;
      hresp  = RESP_OKAY;
    end
  endfunction

  function automatic void arbiter_drive();
    if (arb_split_hold > 0 || arb_loss > 0) hgrant = 1'b0;
    else if (hbusreq) hgrant = arb_req_run >= arb_delay;
    else hgrant = cfg_park;
  endfunction

  // ------------------------------------------------------- the reference
  // Registers and collection (sections 3, 5, 6, 8).
  bit r_en, r_owner, r_error, r_flush_pend;
  logic [15:0] r_idle_time;
  logic [2:0] r_irq_en, r_irq_status;
  logic [16:0] r_irq_thresh;
  logic [31:0] r_ring_base;
  logic [12:0] r_ring_size;
  int unsigned r_wr_idx, r_rd_idx;
  bit r_wr_wrap, r_rd_wrap;
  int unsigned r_seq;
  logic [31:0] r_written, r_err_addr;
  int unsigned r_fill, r_idle, r_held, r_commits_left;
  bit r_rewind_now, r_take_exp, r_irq_exp, r_seq_running_q;
  logic [39:0] r_buf_rec[RECORDS_PER_BURST];
  int unsigned r_buf_seq[RECORDS_PER_BURST];
  longint unsigned r_buf_push[RECORDS_PER_BURST];
  // The transaction and the AHB master (section 7).
  bus_state_e b_state;
  logic [31:0] t_addr;
  int unsigned t_fill, t_beats, t_first_seq, t_first_idx;
  bit t_burst, t_void;
  // A start decided in a cycle with a FIFO clear, and that cycle.
  logic [39:0] t_rec[RECORDS_PER_BURST];
  int unsigned t_seq[RECORDS_PER_BURST];
  longint unsigned t_push_last;
  int unsigned b_next_issue, b_ap_beat, b_beats_ok;
  bit b_ap_nonseq, b_ap_cancel;
  logic [2:0] b_seg_burst;
  bit b_dp_valid;
  int unsigned b_dp_beat;
  logic [31:0] b_dp_addr;
  logic [31:0] e_haddr, e_hwdata;
  logic [2:0] e_hburst;
  // Records committed to the ring and not yet read by the software model.
  logic [63:0] sw_expect[$];
  // APB write decided in its setup phase, applied on the edge ending access.
  bit apb_apply = 1'b0;
  logic [11:0] apb_apply_addr;
  logic [31:0] apb_apply_data;
  // Figures.
  longint unsigned last_rise = 0, last_commit_rise = 0;
  int unsigned burst_latency_max = 0;
  longint unsigned error_first_cycle = 0, last_rewind = 0;

  function automatic void ref_reset();
    r_en = 1'b0;
    r_owner = 1'b0;
    r_error = 1'b0;
    r_flush_pend = 1'b0;
    r_idle_time = IDLE_TIME_RESET;
    r_irq_en = '0;
    r_irq_status = '0;
    r_irq_thresh = '0;
    r_ring_base = '0;
    r_ring_size = '0;
    r_wr_idx = 0;
    r_rd_idx = 0;
    r_wr_wrap = 1'b0;
    r_rd_wrap = 1'b0;
    r_seq = 0;
    r_written = '0;
    r_err_addr = '0;
    r_fill = 0;
    r_idle = 0;
    r_held = 0;
    r_commits_left = 0;
    r_rewind_now = 1'b0;
    r_take_exp = 1'b0;
    r_irq_exp = 1'b0;
    r_seq_running_q = 1'b0;
    b_state = BUS_IDLE;
    t_void = 1'b0;
    b_ap_cancel = 1'b0;
    b_dp_valid = 1'b0;
    e_haddr = '0;
    e_hwdata = '0;
    e_hburst = BURST_SINGLE;
    sw_expect.delete();
    apb_apply = 1'b0;
  endfunction

  function automatic int unsigned ring_records();
    return 8 * r_ring_size;
  endfunction

  function automatic int unsigned level_of(int unsigned wr_idx, bit wr_wrap, int unsigned rd_idx,
                                           bit rd_wrap);
    return (wr_wrap == rd_wrap) ? wr_idx - rd_idx : wr_idx + ring_records() - rd_idx;
  endfunction

  function automatic int unsigned ring_level();
    return level_of(r_wr_idx, r_wr_wrap, r_rd_idx, r_rd_wrap);
  endfunction

  function automatic int unsigned ring_free();
    return ring_records() - ring_level();
  endfunction

  function automatic int unsigned ring_limit();
    int unsigned room;
    room = RECORDS_PER_BURST - (r_wr_idx % RECORDS_PER_BURST);
    return (room < ring_free()) ? room : ring_free();
  endfunction

  function automatic bit ref_busy();
    return b_state != BUS_IDLE || r_fill > 0 || r_take_exp || r_commits_left > 0 || r_rewind_now;
  endfunction

  function automatic logic [31:0] beat_word(int unsigned beat);
    logic [39:0] rec;
    rec = t_rec[beat/2];
    return (beat % 2 == 0) ? {rec[39:32], 8'(t_seq[beat/2] >> 16), 16'(t_seq[beat/2])} : rec[31:0];
  endfunction

  // Memory write by the slave: inside the ring, never over unread records.
  function automatic void mem_write(logic [31:0] addr, logic [31:0] data);
    int unsigned ring_bytes;
    int unsigned idx;
    okay_beats++;
    mem[addr]  = data;
    ring_bytes = 64 * r_ring_size;
    if (addr < r_ring_base || addr >= r_ring_base + ring_bytes) begin
      mismatch("memory", $sformatf("write at %h outside the ring", addr));
      return;
    end
    idx = (addr - r_ring_base) / 8;
    if (((idx + ring_records() - r_rd_idx) % ring_records()) < ring_level())
      mismatch("memory", $sformatf("write at %h overwrites an unread ring record", addr));
  endfunction

  function automatic void advance_wr(int unsigned count);
    r_wr_idx += count;
    if (r_wr_idx >= ring_records()) begin
      r_wr_idx -= ring_records();
      r_wr_wrap = !r_wr_wrap;
    end
  endfunction

  // One edge of the reference, from the values of the cycle before it.
  function automatic void ref_edge();
    int unsigned limit, untaken;
    bit in_prog, collects, take_acc, idle_expired, start, done, level_irq, seq_fall;
    bit ev_complete, ev_error, ev_retry, resp_first, ap_done;
    logic [ 2:0] irq_set;
    logic [31:0] ev_err_addr;
    limit = ring_limit();
    in_prog = b_state != BUS_IDLE;
    collects = r_en && r_owner && p_drain_owner && !r_error && !in_prog;
    take_acc = p_take && p_head_valid && !p_flush;
    untaken = (p_level >= r_held) ? p_level - r_held : 0;
    idle_expired = r_fill >= 1 && r_idle >= r_idle_time;
    // Section 6, Start: no start in a cycle with a FIFO clear.
    start = !p_take && !p_flush && !in_prog && r_commits_left == 0 && !r_rewind_now && !r_error
        && r_fill >= 1
        && (r_fill == RECORDS_PER_BURST || r_fill == limit || idle_expired
        || (r_flush_pend && untaken == 0) || !r_en || !r_owner || !p_drain_owner);
    done = r_flush_pend && r_en && r_fill == 0 && !p_take && r_commits_left == 0 && !r_rewind_now
        && !in_prog && untaken == 0 && p_drain_owner;
    // Every flush-done condition but EN = 1: the flush is cancelled, no
    // FLUSH_DONE (section 6, Flush).
    if (r_flush_pend && !r_en && r_fill == 0 && !p_take && r_commits_left == 0 && !r_rewind_now
        && !in_prog && untaken == 0 && p_drain_owner)
      saw("flush_done_en_off");
    level_irq = ring_level() > r_irq_thresh;
    seq_fall = r_seq_running_q && !p_seq_running;

    // Expected outputs of the cycle after this edge that depend on the
    // cycle before it.
    r_irq_exp = |(r_irq_status & r_irq_en);
    r_take_exp = collects && p_head_valid && !p_take && !p_flush && r_fill < limit && !start;

    // AHB master.
    ev_complete = 1'b0;
    ev_error = 1'b0;
    ev_retry = 1'b0;
    ev_err_addr = '0;
    resp_first = b_dp_valid && !p_hready && p_hresp != RESP_OKAY;
    if (in_prog) begin
      if (resp_first) begin
        if (b_state == BUS_CTRL) b_ap_cancel = 1'b1;
      end else if (p_hready) begin
        ap_done = b_state == BUS_CTRL && !b_ap_cancel;
        if (b_dp_valid) begin
          if (p_hresp == RESP_OKAY) begin
            if (b_dp_beat != b_beats_ok)
              mismatch("beat", $sformatf(
                       "beat %0d completed, beat %0d expected", b_dp_beat, b_beats_ok));
            b_beats_ok++;
            if (b_dp_beat == t_beats - 1) ev_complete = 1'b1;
          end else if (p_hresp == RESP_ERROR) begin
            ev_error = 1'b1;
            ev_err_addr = b_dp_addr;
          end else begin
            ev_retry = 1'b1;
            b_next_issue = b_dp_beat;
            saw(p_hresp == RESP_RETRY ? "retry" : "split");
          end
          b_dp_valid = 1'b0;
        end
        // A one-cycle non-OKAY response: the address phase completing on the
        // same edge gets its HWDATA, no response is tracked, the beat is
        // re-sent.
        if ((ev_error || ev_retry) && ap_done) begin
          e_hwdata = beat_word(b_ap_beat);
          saw("break_hwdata");
        end
        if (ev_error || ev_complete) begin
          b_state = BUS_IDLE;
          b_ap_cancel = 1'b0;
        end else if (ev_retry) begin
          b_state = BUS_ARB;
          b_ap_cancel = 1'b0;
        end else if (ap_done) begin
          b_dp_valid = 1'b1;
          b_dp_beat = b_ap_beat;
          b_dp_addr = t_addr + 4 * b_ap_beat;
          e_hwdata = beat_word(b_ap_beat);
          b_next_issue = b_ap_beat + 1;
          if (b_ap_beat == t_beats - 1) begin
            b_state = BUS_DATA;
          end else if (p_hgrant) begin
            b_ap_beat++;
            b_ap_nonseq = !t_burst;
          end else begin
            b_state = BUS_ARB;
          end
        end else if (b_state == BUS_ARB && p_hgrant) begin
          b_state = BUS_CTRL;
          b_ap_beat = b_next_issue;
          b_ap_nonseq = 1'b1;
          b_seg_burst = !t_burst ? BURST_SINGLE : (b_next_issue == 0 ? BURST_INCR16 : BURST_INCR);
        end
      end
    end

    // Collection, commit and rewind.
    irq_set = '0;
    if (level_irq) irq_set |= IRQ_LEVEL;
    if (r_commits_left > 0) r_commits_left--;
    r_rewind_now = 1'b0;
    r_idle = (take_acc || r_fill == 0) ? 0 : ((r_idle < 65535) ? r_idle + 1 : 65535);
    if (take_acc) begin
      if (r_fill >= RECORDS_PER_BURST) begin
        mismatch("take", "take accepted with a full burst buffer");
      end else begin
        r_buf_rec[r_fill]  = p_head_record;
        r_buf_seq[r_fill]  = r_seq;
        r_buf_push[r_fill] = fifo_head_push_prev;
        r_fill++;
      end
      r_seq = (r_seq + 1) % SEQ_MOD;
      r_held++;
    end
    if (p_commit && r_held > 0) r_held--;
    if (p_rewind || p_flush) r_held = 0;
    if (p_flush && (in_prog || start)) begin
      t_void = 1'b1;
      saw("void");
    end
    if (debug_from != 0 && cycle >= debug_from && cycle < debug_from + 40)
      $display(
          "  ref %0d: start %0d fill %0d limit %0d idle %0d/%0d pend %0d untaken %0d en %0d own %0d down %0d take %0d hv %0d flush %0d bus %0d",
          cycle - 1,
          start,
          r_fill,
          limit,
          r_idle,
          r_idle_time,
          r_flush_pend,
          untaken,
          r_en,
          r_owner,
          p_drain_owner,
          p_take,
          p_head_valid,
          p_flush,
          b_state
      );
    if (start) begin
      b_state = BUS_ARB;
      t_fill = r_fill;
      t_beats = 2 * r_fill;
      t_burst = r_fill == RECORDS_PER_BURST;
      t_addr = r_ring_base + 8 * r_wr_idx;
      t_first_idx = r_wr_idx;
      t_first_seq = (r_seq + SEQ_MOD - r_fill) % SEQ_MOD;
      t_void = 1'b0;
      for (int i = 0; i < RECORDS_PER_BURST; i++) begin
        t_rec[i] = r_buf_rec[i];
        t_seq[i] = r_buf_seq[i];
      end
      t_push_last  = r_buf_push[r_fill-1];
      b_next_issue = 0;
      b_beats_ok   = 0;
      b_dp_valid   = 1'b0;
      b_ap_cancel  = 1'b0;
      saw(t_burst ? "burst" : "singles");
    end
    if (ev_complete) begin
      if (!t_void) begin
        for (int m = 0; m < int'(t_fill); m++) begin
          logic [31:0] word0, word1, addr;
          addr  = t_addr + 8 * m;
          word0 = mem.exists(addr) ? mem[addr] : 32'hxxxx_xxxx;
          word1 = mem.exists(addr + 4) ? mem[addr+4] : 32'hxxxx_xxxx;
          if (word0 !== {t_rec[m][39:32], 24'(t_seq[m])} || word1 !== t_rec[m][31:0])
            mismatch("memory", $sformatf(
                     "record %0d at %h is %h %h, expected %h %h",
                     m,
                     addr,
                     word0,
                     word1,
                     {
                       t_rec[m][39:32], 24'(t_seq[m])
                     },
                     t_rec[m][31:0]
                     ));
          sw_expect.push_back({t_rec[m][39:32], 24'(t_seq[m]), t_rec[m][31:0]});
        end
        advance_wr(t_fill);
        r_written += t_fill;
        r_commits_left = t_fill;
        if (t_burst && cycle - t_push_last > burst_latency_max)
          burst_latency_max = cycle - t_push_last;
        if (ring_free() == 0) saw("ring_full");
      end
      r_fill = 0;
    end
    if (ev_error) begin
      r_error = 1'b1;
      irq_set |= IRQ_ERROR;
      r_err_addr = ev_err_addr;
      r_fill = 0;
      if (!t_void) begin
        r_seq = t_first_seq;
        r_rewind_now = 1'b1;
      end
      saw("error_response");
    end
    if (p_flush) begin
      r_fill = 0;
      r_commits_left = 0;
    end
    if (done) begin
      irq_set |= IRQ_FLUSH_DONE;
      saw("flush_done");
    end
    // EN = 0 (a cycle with EN low) and an ERROR response (its end edge)
    // cancel a pending flush; a request while STATUS.ERROR is set is taken,
    // as requests depend on EN only (section 6, "Flush").
    r_flush_pend = r_flush_pend && r_en && !ev_error && !done;
    if (seq_fall && r_en) begin
      r_flush_pend = 1'b1;
      saw("stop_flush");
    end
    r_seq_running_q = p_seq_running;

    // APB write of the access phase that ends on this edge; events of the
    // same cycle win over a W1C clear.
    if (apb_apply) begin
      apb_apply = 1'b0;
      case (apb_apply_addr)
        REG_CTRL: begin
          r_en = apb_apply_data[0];
          r_owner = apb_apply_data[1];
          if (apb_apply_data[2] && apb_apply_data[0]) r_flush_pend = 1'b1;
          if (apb_apply_data[3] && !ev_error) r_error = 1'b0;
          if (apb_apply_data[3] && ev_error) saw("err_clr_at_error");
        end
        REG_IDLE_TIME: r_idle_time = apb_apply_data[15:0];
        REG_IRQ_EN: r_irq_en = apb_apply_data[2:0];
        REG_IRQ_THRESH: r_irq_thresh = apb_apply_data[16:0];
        REG_IRQ_STATUS: r_irq_status &= ~apb_apply_data[2:0];
        REG_RING_BASE, REG_RING_SIZE: begin
          if (apb_apply_addr == REG_RING_BASE) r_ring_base = {apb_apply_data[31:6], 6'b0};
          else r_ring_size = apb_apply_data[12:0];
          r_wr_idx  = 0;
          r_wr_wrap = 1'b0;
          r_rd_idx  = 0;
          r_rd_wrap = 1'b0;
          r_written = '0;
          sw_expect.delete();
        end
        REG_RING_RD: begin
          r_rd_idx  = apb_apply_data[15:0];
          r_rd_wrap = apb_apply_data[16];
        end
        REG_SEQ: r_seq = apb_apply_data[23:0];
        default: ;
      endcase
    end
    r_irq_status |= irq_set;
  endfunction

  // Register read value and PSLVERR of a transfer whose setup phase is now.
  function automatic void apb_expect(bit write, logic [11:0] addr, logic [31:0] data,
                                     output logic [31:0] rdata, output bit err);
    logic [11:0] offset;
    bit idle_now;
    offset = {addr[11:2], 2'b00};
    rdata = '0;
    err = 1'b0;
    idle_now = !r_en && !ref_busy();
    case (offset)
      REG_CTRL: rdata = {30'b0, r_owner, r_en};
      REG_STATUS: begin
        rdata = {27'b0, r_flush_pend, drain_owner, r_error, ring_free() == 0, ref_busy()};
        err   = write;
      end
      REG_IDLE_TIME: rdata = {16'b0, r_idle_time};
      REG_IRQ_EN: rdata = {29'b0, r_irq_en};
      REG_IRQ_THRESH: rdata = {15'b0, r_irq_thresh};
      REG_IRQ_STATUS: rdata = {29'b0, r_irq_status};
      REG_RING_BASE: begin
        rdata = r_ring_base;
        err   = write && !idle_now;
      end
      REG_RING_SIZE: begin
        rdata = {19'b0, r_ring_size};
        err   = write && !idle_now;
      end
      REG_RING_WR: begin
        rdata = {15'b0, r_wr_wrap, 16'(r_wr_idx)};
        err   = write;
      end
      REG_RING_RD: begin
        int unsigned idx;
        bit wrap;
        rdata = {15'b0, r_rd_wrap, 16'(r_rd_idx)};
        idx   = data[15:0];
        wrap  = data[16];
        if (write) begin
          err = !(idx < ring_records() && ((wrap == r_wr_wrap && idx <= r_wr_idx)
              || (wrap != r_wr_wrap && idx >= r_wr_idx))
              && level_of(r_wr_idx, r_wr_wrap, idx, wrap) <= ring_level());
        end
      end
      REG_RING_LEVEL: begin
        rdata = {15'b0, 17'(ring_level())};
        err   = write;
      end
      REG_SEQ: begin
        rdata = {8'b0, 24'(r_seq)};
        err   = write && !idle_now;
      end
      REG_WRITTEN: begin
        rdata = r_written;
        err   = write;
      end
      REG_ERR_ADDR: begin
        rdata = r_err_addr;
        err   = write;
      end
      REG_FIFO_STAT: begin
        rdata = {7'b0, cap_overflow, 1'b0, cap_level, cap_dropped};
        err   = write;
      end
      default: err = 1'b1;
    endcase
    if (err) saw($sformatf("pslverr_%s_%03h", write ? "w" : "r", offset));
  endfunction

  // ------------------------------------------------------- APB driver
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
  } apb_req_t;
  apb_req_t apb_q[$];
  int unsigned apb_issued = 0, apb_completed = 0;
  logic [31:0] apb_res_data[int unsigned];
  bit apb_res_err[int unsigned];
  int apb_phase = 0;  // 0 idle, 1 setup, 2 access
  apb_req_t apb_cur;
  logic [31:0] apb_exp_data;
  bit apb_exp_err;

  function automatic void apb_drive();
    if (apb_phase == 1) begin
      apb_phase = 2;
      penable   = 1'b1;
      return;
    end
    if (apb_phase == 2) begin
      apb_phase = 0;
      apb_completed++;
    end
    psel = 1'b0;
    penable = 1'b0;
    if (apb_q.size() > 0 && !in_reset()) begin
      apb_cur = apb_q.pop_front();
      apb_phase = 1;
      psel = 1'b1;
      pwrite = apb_cur.write;
      paddr = apb_cur.addr;
      pwdata = apb_cur.write ? apb_cur.data : $urandom;
    end
  endfunction

  function automatic void apb_check();
    if (apb_phase == 1) begin
      apb_expect(apb_cur.write, apb_cur.addr, apb_cur.data, apb_exp_data, apb_exp_err);
    end else if (apb_phase == 2) begin
      if (!pready) mismatch("apb", "PREADY low in the access phase");
      if (pslverr !== apb_exp_err)
        mismatch("apb", $sformatf(
                 "%s %h: PSLVERR %b, expected %b",
                 apb_cur.write ? "write" : "read",
                 apb_cur.addr,
                 pslverr,
                 apb_exp_err
                 ));
      if (!apb_cur.write && !apb_exp_err && prdata !== apb_exp_data)
        mismatch("apb", $sformatf("read %h: %h, expected %h", apb_cur.addr, prdata, apb_exp_data));
      apb_res_data[apb_completed] = prdata;
      apb_res_err[apb_completed]  = pslverr;
      if (apb_cur.write && !apb_exp_err) begin
        apb_apply = 1'b1;
        apb_apply_addr = {apb_cur.addr[11:2], 2'b00};
        apb_apply_data = apb_cur.data;
      end
    end
  endfunction

  event cycle_done;

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task automatic apb_xfer(bit write, logic [11:0] addr, logic [31:0] data,
                          output logic [31:0] rdata, output bit err);
    int unsigned id;
    id = apb_issued++;
    apb_q.push_back('{write, addr, data});
    while (apb_completed <= id) @(cycle_done);
    rdata = apb_res_data[id];
    err   = apb_res_err[id];
    apb_res_data.delete(id);
    apb_res_err.delete(id);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b1, addr, data, rdata, err);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb_xfer(1'b0, addr, '0, rdata, err);
  endtask

  // ----------------------------------------------------- record source
  function automatic logic [39:0] new_record(logic [3:0] tag);
    id_counter++;
    return {tag, 1'b1, 1'b0, 2'b00, 32'(id_counter * 32'h9e37_79b9)};
  endfunction

  function automatic void source_drive();
    bit want;
    c_push = 1'b0;
    c_push_first = 1'b0;
    c_push_second = 1'b0;
    c_push_rec = '0;
    if (pair_second_due) begin
      pair_second_due = 1'b0;
      c_push = 1'b1;
      c_push_second = 1'b1;
      c_push_rec = new_record(TAG_TS_FINE);
      return;
    end
    case (cfg_src_mode)
      1: want = (cycle % cfg_src_period) == 0;
      2: want = $urandom_range(999, 0) < cfg_src_pm;
      default: want = 1'b0;
    endcase
    if (!want || in_reset()) return;
    if (cfg_src_left == 1) cfg_src_mode = 0;
    if (cfg_src_left > 0) cfg_src_left--;
    c_push = 1'b1;
    if (cfg_src_mode == 2 && $urandom_range(999, 0) < cfg_pair_pm) begin
      c_push_first = 1'b1;
      pair_second_due = 1'b1;
      c_push_rec = new_record(TAG_TS_COARSE);
    end else begin
      c_push_rec = new_record(4'($urandom_range(NUM_SOURCE_TAGS - 1, 0)));
    end
  endfunction

  // Host streamer stand-in: takes the head while it owns the FIFO, commits
  // after a while, sometimes rewinds.
  function automatic void host_drive();
    c_host_take   = 1'b0;
    c_host_commit = 1'b0;
    c_host_rewind = 1'b0;
    if (owner_q) return;
    if (host_taken > 0) begin
      if (host_hold == 0) c_host_commit = 1'b1;
      else if ($urandom_range(299, 0) == 0) c_host_rewind = 1'b1;
    end else if (cfg_host_reader && fifo_raw_head_valid() && $urandom_range(3, 0) == 0) begin
      c_host_take = 1'b1;
    end
  endfunction

  function automatic void host_edge();
    if (p_flush) begin
      host_taken = 0;
      return;
    end
    if (owner_q) return;
    if (p_host_commit) host_taken = 0;
    if (p_host_rewind) host_taken = 0;
    if (p_host_take && fifo_raw_head_valid_prev) begin
      host_taken = 1;
      host_hold  = $urandom_range(40, 2);
    end else if (host_hold > 0) begin
      host_hold--;
    end
  endfunction

  // ------------------------------------------------ resets in operation
  function automatic bit in_reset();
    return cfg_rst || aim_rst_left > 0;
  endfunction

  // A reset edge in operation: the FIFO's records are gone with the core's
  // reset, and the APB transfers in flight or queued end without effect
  // (their waiting callers see PSLVERR and the new reset epoch).
  function automatic void reset_cut();
    reset_lost_records += fifo_q.size();
    if (apb_phase != 0) begin
      apb_res_data[apb_completed] = '0;
      apb_res_err[apb_completed]  = 1'b1;
      apb_completed++;
    end
    while (apb_q.size() > 0) begin
      void'(apb_q.pop_front());
      apb_res_data[apb_completed] = '0;
      apb_res_err[apb_completed]  = 1'b1;
      apb_completed++;
    end
    inject_after = -1;
    pair_second_due = 1'b0;
  endfunction

  // Starts a reset of 1 .. 5 cycles in this cycle when the reference is in
  // the aimed state; counts the remaining cycles of a reset under way.
  function automatic void aim_reset();
    bit hit;
    if (aim_rst_left > 0) begin
      aim_rst_left--;
      return;
    end
    if (cfg_rst) return;
    case (reset_aim)
      AIM_ARB: hit = b_state == BUS_ARB;
      AIM_MID_BURST: hit = b_state == BUS_CTRL && t_burst && b_ap_beat >= 3 && b_ap_beat <= 12;
      AIM_RESP_FIRST:
      hit = slave_dp && slave_dp_resp != RESP_OKAY && !slave_dp_break
          && slave_dp_cycles == slave_dp_wait;
      AIM_RESP_SECOND:
      hit = slave_dp && slave_dp_resp != RESP_OKAY && !slave_dp_break
          && slave_dp_cycles == slave_dp_wait + 1;
      AIM_FLUSH:
      hit = r_flush_pend && (b_state != BUS_IDLE || r_fill > 0 || r_commits_left > 0)
          && $urandom_range(3, 0) == 0;
      AIM_RANDOM: hit = $urandom_range(999_999, 0) < aim_random_pm;
      default: hit = 1'b0;
    endcase
    if (!hit) return;
    saw($sformatf("reset_%s", reset_aim.name()));
    if (reset_aim != AIM_RANDOM) reset_aim = AIM_NONE;
    aim_rst_left = $urandom_range(5, 1);
    if (aim_rst_left == 1) saw("reset_one_cycle");
    reset_epoch++;
  endfunction

  // ---------------------------------------------------- one cycle
  function automatic void check(string kind, logic [31:0] actual, logic [31:0] expected);
    if (actual !== expected) mismatch(kind, $sformatf("%h, expected %h", actual, expected));
  endfunction

  function automatic void step();
    bit owner_before;
    cycle++;
    // The edge that starts this cycle.
    owner_before = owner_q;
    if (!p_rst) begin
      if (fifo_q.size() > 0 || apb_phase != 0 || apb_q.size() > 0) reset_cut();
      fifo_reset();
      slave_reset();
      ref_reset();
      apb_phase = 0;
    end else begin
      slave_edge();
      ref_edge();
      host_edge();
      fifo_edge();
    end
    if (fifo_q.size() > fifo_max_level) fifo_max_level = fifo_q.size();

    // Inputs of this cycle.
    aim_reset();
    rst_n = !in_reset();
    // A clear in the cycle in which a transaction is due to start, when
    // asked for: fill = 8 after the eighth take, no take in this cycle.
    if (clear_on_start && r_fill == RECORDS_PER_BURST && b_state == BUS_IDLE && !r_take_exp
        && r_commits_left == 0 && !r_rewind_now && !r_error) begin
      req_clear = 1'b1;
      clear_on_start = 1'b0;
      saw("clear_in_start_cycle");
    end
    cap_flush = req_clear && !in_reset();
    // The APB hooks start a setup phase in this cycle: the driver must be
    // free (not in a setup phase, nothing queued).
    if (err_clr_on_error && slave_dp && slave_dp_resp == RESP_ERROR && !slave_dp_break
        && slave_dp_cycles == slave_dp_wait && apb_phase != 1 && apb_q.size() == 0) begin
      hook_apb_id = apb_issued++;
      apb_q.push_back('{1'b1, REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR});
      err_clr_on_error = 1'b0;
      hook_cycle = cycle;
      saw("hook_err_clr_on_error");
    end
    if (en_off_on_flush_done && r_flush_pend && r_en && r_commits_left == 2 && b_state == BUS_IDLE
        && apb_phase != 1 && apb_q.size() == 0) begin
      hook_apb_id = apb_issued++;
      apb_q.push_back('{1'b1, REG_CTRL, CTRL_OWNER});
      en_off_on_flush_done = 1'b0;
      hook_cycle = cycle;
      saw("hook_en_off_on_flush_done");
    end
    req_clear = 1'b0;
    cap_head_valid = owner_q && fifo_raw_head_valid();
    cap_head_record = cap_head_valid ? fifo_q[fifo_taken].rec : '0;
    cap_level = 7'(fifo_q.size());
    cap_overflow = fifo_overflow;
    cap_dropped = 16'(fifo_dropped);
    drain_owner = owner_q;
    seq_running = cfg_seq_running;
    slave_drive();
    arbiter_drive();
    apb_drive();
    source_drive();
    host_drive();

    // Outputs of this cycle against the reference.
    if (p_rst && rst_n) begin
      check("take", cap_take, r_take_exp);
      check("commit", cap_commit, r_commits_left > 0);
      check("rewind", cap_rewind, r_rewind_now);
      check("hbusreq", hbusreq, b_state == BUS_ARB || b_state == BUS_CTRL);
      check("hlock", hlock, b_state == BUS_ARB || b_state == BUS_CTRL);
      if (b_state == BUS_CTRL && !b_ap_cancel) begin
        e_haddr  = t_addr + 4 * b_ap_beat;
        e_hburst = b_seg_burst;
      end
      check("htrans", htrans,
            (b_state == BUS_CTRL && !b_ap_cancel) ?
                                  (b_ap_nonseq ? TRANS_NONSEQ : TRANS_SEQ) : TRANS_IDLE);
      check("haddr", haddr, e_haddr);
      check("hburst", hburst, e_hburst);
      check("hwdata", hwdata, e_hwdata);
      check("drain_req", drain_req, r_owner);
      check("irq", irq, r_irq_exp);
      apb_check();
    end else if (p_rst == 1'b0) begin
      // First cycle after a reset edge: reset values (section 2).
      check("reset", {
            hbusreq,
            hlock,
            htrans,
            hburst,
            cap_take,
            cap_commit,
            cap_rewind,
            irq,
            drain_req,
            pready,
            pslverr
            }, '0);
      check("reset_haddr", haddr, '0);
      check("reset_hwdata", hwdata, '0);
      check("reset_prdata", prdata, '0);
    end
    if (hbusreq && !p_hbusreq) last_rise = cycle;
    if (cap_commit && !p_commit) last_commit_rise = cycle;
    if (slave_dp && !hready && hresp == RESP_ERROR) error_first_cycle = cycle;
    if (cap_rewind && !p_rewind) last_rewind = cycle;

    // Keep this cycle for the next edge.
    p_rst = rst_n;
    p_hbusreq = hbusreq;
    p_hlock = hlock;
    p_hgrant = hgrant;
    p_hready = hready;
    p_hresp = hresp;
    p_htrans = htrans;
    p_haddr = haddr;
    p_hwdata = hwdata;
    p_take = cap_take;
    p_commit = cap_commit;
    p_rewind = cap_rewind;
    p_head_valid = cap_head_valid;
    p_head_record = cap_head_record;
    p_flush = cap_flush;
    p_level = cap_level;
    p_drain_owner = drain_owner;
    p_seq_running = seq_running;
    p_drain_req = drain_req;
    p_push = c_push;
    p_push_first = c_push_first;
    p_push_second = c_push_second;
    p_push_rec = c_push_rec;
    p_host_take = c_host_take;
    p_host_commit = c_host_commit;
    p_host_rewind = c_host_rewind;
    fifo_raw_head_valid_prev = fifo_raw_head_valid();
    fifo_head_push_prev = fifo_raw_head_valid() ? fifo_q[fifo_taken].push_cycle : 0;
    p_psel = psel;
    p_penable = penable;
  endfunction

  initial begin
    rst_n = 1'b0;
    p_rst = 1'b0;
    hgrant = 1'b0;
    hready = 1'b1;
    hresp = RESP_OKAY;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    cap_head_valid = 1'b0;
    cap_head_record = '0;
    cap_level = '0;
    cap_overflow = 1'b0;
    cap_dropped = '0;
    cap_flush = 1'b0;
    seq_running = 1'b0;
    drain_owner = 1'b0;
    fifo_reset();
    slave_reset();
    ref_reset();
    forever begin
      @(negedge clk);
      step();
      ->cycle_done;
    end
  end

  // ------------------------------------------------------ test sequence
  logic [31:0] sw_base;
  int unsigned sw_records;

  task automatic reset_dut();
    cfg_rst = 1'b1;
    wait_cycles(4);
    cfg_rst = 1'b0;
    wait_cycles(2);
  endtask

  // Ring setup while idle: base, size in slots, then enable.
  task automatic ring_setup(logic [31:0] base, int unsigned slots, bit enable);
    apb_write(REG_CTRL, 32'h0);
    wait_idle();
    apb_write(REG_RING_BASE, base);
    apb_write(REG_RING_SIZE, slots);
    sw_base = base;
    sw_records = 8 * slots;
    if (enable) apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
  endtask

  task automatic wait_idle();
    logic [31:0] status;
    int unsigned tries;
    tries = 0;
    do begin
      apb_read(REG_STATUS, status);
      tries++;
      if (tries > 20000) begin
        mismatch("hang", "STATUS.BUSY never fell");
        break;
      end
    end while (status[0]);
  endtask

  // Software model: reads the ring between RD and WR, compares every record
  // with the ones the reference committed, in order, and moves RD.
  task automatic sw_consume(int unsigned max_records);
    logic [31:0] level_word, rd_word, addr;
    int unsigned count, idx;
    bit wrap;
    logic [63:0] expected, actual;
    int unsigned epoch;
    epoch = reset_epoch;
    apb_read(REG_RING_LEVEL, level_word);
    apb_read(REG_RING_RD, rd_word);
    // A reset in operation restarted the ring: nothing left to read.
    if (reset_epoch != epoch || in_reset()) return;
    count = (level_word < max_records) ? level_word : max_records;
    if (count == 0) return;
    idx  = rd_word[15:0];
    wrap = rd_word[16];
    for (int i = 0; i < int'(count); i++) begin
      addr = sw_base + 8 * idx;
      actual = {
        mem.exists(addr) ? mem[addr] : 32'hxxxx_xxxx,
        mem.exists(addr + 4) ? mem[addr+4] : 32'hxxxx_xxxx
      };
      if (sw_expect.size() == 0) begin
        mismatch("ring", $sformatf("record at %h in the ring, none expected", addr));
      end else begin
        expected = sw_expect.pop_front();
        if (actual !== expected)
          mismatch("ring", $sformatf("record at %h is %h, expected %h", addr, actual, expected));
      end
      idx++;
      if (idx == sw_records) begin
        idx  = 0;
        wrap = !wrap;
      end
    end
    apb_write(REG_RING_RD, {15'b0, wrap, 16'(idx)});
  endtask

  // Background software: consumes the ring while running.
  bit sw_auto = 1'b0;
  int unsigned sw_period = 200;
  bit sw_busy = 1'b0;
  initial begin
    forever begin
      wait_cycles(sw_period);
      if (sw_auto && !in_reset()) begin
        sw_busy = 1'b1;
        sw_consume(64);
        sw_busy = 1'b0;
      end
    end
  end

  task automatic sw_stop();
    sw_auto = 1'b0;
    while (sw_busy) wait_cycles(1);
  endtask

  // Stops the source, flushes, waits until every record is in the ring and
  // read, then checks that nothing is left anywhere.
  task automatic drain_all(string phase);
    logic [31:0] status, ctrl;
    int unsigned tries;
    cfg_src_mode = 0;
    cfg_host_reader = 1'b0;
    wait_cycles(4);
    apb_read(REG_CTRL, ctrl);
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
    tries = 0;
    do begin
      sw_consume(1000);
      apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR | CTRL_FLUSH);
      wait_cycles(300);
      apb_read(REG_STATUS, status);
      tries++;
    end while ((fifo_q.size() != 0 || status[0] || status[4]) && tries < 400);
    sw_consume(100000);
    if (fifo_q.size() != 0)
      $display(
          "  state: taken %0d owner %0d host_taken %0d hold %0d en %0d owner_reg %0d error %0d level %0d free %0d fill %0d bus %0d head %0d pend %0d held %0d",
          fifo_taken,
          owner_q,
          host_taken,
          host_hold,
          r_en,
          r_owner,
          r_error,
          ring_level(),
          ring_free(),
          r_fill,
          b_state,
          fifo_raw_head_valid(),
          r_flush_pend,
          r_held
      );
    if (fifo_q.size() != 0 || sw_expect.size() != 0)
      mismatch("drain", $sformatf(
               "%s: %0d records left in the FIFO, %0d in the ring",
               phase,
               fifo_q.size(),
               sw_expect.size()
               ));
    if (accepted_pushes != drain_commits + host_commits + fifo_q.size() + flushed_records
        + reset_lost_records)
      mismatch("drain", $sformatf(
               "%s: %0d records accepted, %0d committed, %0d cleared, %0d lost by resets",
               phase,
               accepted_pushes,
               drain_commits + host_commits,
               flushed_records,
               reset_lost_records
               ));
    $display("phase %s: %0d records accepted, %0d to memory, %0d to the host, %0d cleared", phase,
             accepted_pushes, drain_commits, host_commits, flushed_records);
  endtask

  task automatic fifo_clear();
    req_clear = 1'b1;
    wait_cycles(1);
  endtask

  task automatic quiet_bus();
    cfg_ws_fixed = 0;
    cfg_retry_pm = 0;
    cfg_split_pm = 0;
    cfg_error_pm = 0;
    cfg_grant_fixed = 0;
    cfg_loss_pm = 0;
    cfg_foreign_pm = 0;
    cfg_park = 1'b0;
    cfg_break_pm = 0;
  endtask

  task automatic push_records(int unsigned count, int unsigned period);
    cfg_src_period = period;
    cfg_src_left   = count;
    cfg_src_mode   = 1;
    while (cfg_src_mode != 0) wait_cycles(1);
  endtask

  // Register access types, reset values and every PSLVERR case.
  task automatic test_registers();
    logic [31:0] value;
    bit err;
    logic [11:0] regs[15] = '{
        REG_CTRL,
        REG_STATUS,
        REG_IDLE_TIME,
        REG_IRQ_EN,
        REG_IRQ_THRESH,
        REG_IRQ_STATUS,
        REG_RING_BASE,
        REG_RING_SIZE,
        REG_RING_WR,
        REG_RING_RD,
        REG_RING_LEVEL,
        REG_SEQ,
        REG_WRITTEN,
        REG_ERR_ADDR,
        REG_FIFO_STAT
    };
    // Reset values: every read is compared with the reference.
    foreach (regs[i]) apb_read(regs[i], value);
    // PADDR[1:0] are ignored; unmapped offsets fail on read and write.
    foreach (regs[i]) apb_xfer(1'b1, regs[i] | 12'h003, 32'h0, value, err);
    apb_xfer(1'b0, 12'h03C, 32'h0, value, err);
    apb_xfer(1'b1, 12'h03C, 32'hffff_ffff, value, err);
    apb_xfer(1'b0, 12'h800, 32'h0, value, err);
    apb_xfer(1'b1, 12'hFFC, 32'hffff_ffff, value, err);
    // RO registers refuse writes and keep their value.
    foreach (regs[i]) apb_xfer(1'b1, regs[i], 32'hffff_ffff, value, err);
    foreach (regs[i]) apb_read(regs[i], value);
    apb_write(REG_IRQ_STATUS, 32'h7);
    // RW and RWI fields, unlisted bits ignored.
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_IDLE_TIME, 32'hdead_beef);
    apb_write(REG_IRQ_EN, 32'hffff_fff8);
    apb_write(REG_IRQ_THRESH, 32'hffff_ffff);
    apb_write(REG_RING_BASE, 32'hffff_ffff);
    apb_write(REG_RING_SIZE, 32'hffff_ffff);
    apb_write(REG_SEQ, 32'hffff_ffff);
    foreach (regs[i]) apb_read(regs[i], value);
    // RWI refused while enabled.
    apb_write(REG_CTRL, CTRL_EN);
    apb_write(REG_RING_BASE, 32'h0001_0000);
    apb_write(REG_RING_SIZE, 32'h4);
    apb_write(REG_SEQ, 32'h0);
    apb_write(REG_CTRL, 32'h0);
    apb_write(REG_RING_BASE, 32'h0001_0040);
    apb_write(REG_RING_SIZE, 32'h2);
    apb_write(REG_SEQ, 32'h00ff_fff8);
    // RING_RD only forward and not past WR (the ring is empty here).
    apb_write(REG_RING_RD, 32'h0000_0001);
    apb_write(REG_RING_RD, 32'h0001_0000);
    apb_write(REG_RING_RD, 32'h0000_0010);
    apb_write(REG_RING_RD, 32'h0000_0000);
    apb_write(REG_IDLE_TIME, IDLE_TIME_RESET);
    apb_write(REG_IRQ_THRESH, 32'h0);
    foreach (regs[i]) apb_read(regs[i], value);
  endtask

  // Spec diagrams at zero wait states and an immediate grant: the edges from
  // HBUSREQ rising (cycle s) to the first commit.
  task automatic test_diagrams();
    logic [31:0] value;
    quiet_bus();
    ring_setup(32'h0002_0000, 4, 1'b1);
    push_records(8, 2);
    wait_cycles(60);
    if (last_commit_rise - last_rise != 18)
      mismatch(
          "diagram", $sformatf(
          "burst: first commit %0d cycles after HBUSREQ, 18 expected", last_commit_rise - last_rise
          ));
    apb_write(REG_IDLE_TIME, 32'd40);
    push_records(3, 2);
    wait_cycles(100);
    if (last_commit_rise - last_rise != 8)
      mismatch("diagram", $sformatf(
               "3 singles: first commit %0d cycles after HBUSREQ, 8 expected",
               last_commit_rise - last_rise
               ));
    // Five more fill the slot (fill = room), then a burst on the boundary.
    push_records(13, 3);
    wait_cycles(120);
    sw_consume(100);
    // ERROR on beat 5 of a burst: rewind on edge t+3, t+1 the first
    // response cycle; then ERR_CLR and the same records again.
    apb_write(REG_IRQ_EN, {29'b0, IRQ_ERROR | IRQ_FLUSH_DONE});
    inject_after = 5;
    inject_resp  = RESP_ERROR;
    push_records(8, 2);
    wait_cycles(80);
    if (last_rewind - error_first_cycle != 2)
      mismatch("diagram", $sformatf(
               "ERROR: rewind %0d cycles after the first response cycle, 2 expected",
               last_rewind - error_first_cycle
               ));
    apb_read(REG_STATUS, value);
    apb_read(REG_ERR_ADDR, value);
    apb_read(REG_IRQ_STATUS, value);
    apb_write(REG_IRQ_STATUS, {29'b0, IRQ_ERROR});
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
    wait_cycles(80);
    sw_consume(100);
    drain_all("diagrams");
  endtask

  // A FIFO clear in the cycle in which a burst is due to start: the start
  // rule has no clear condition, so a void transaction is expected.
  task automatic test_clear_in_start_cycle();
    quiet_bus();
    ring_setup(32'h0005_0000, 4, 1'b1);
    clear_on_start = 1'b1;
    push_records(8, 2);
    wait_cycles(100);
    push_records(16, 3);
    drain_all("clear in a start cycle");
  endtask

  // The result of an APB transfer started by a hook, once it has ended.
  task automatic hook_apb_wait();
    while (apb_completed <= hook_apb_id) wait_cycles(1);
    apb_res_data.delete(hook_apb_id);
    apb_res_err.delete(hook_apb_id);
  endtask

  function automatic int unsigned seen_count(string what);
    return seen.exists(what) ? seen[what] : 0;
  endfunction

  // A reset and empty counters, so that a directed corner starts from a known
  // state whatever the tests before it left.
  task automatic fresh_start();
    reset_dut();
    accepted_pushes = 0;
    drain_commits = 0;
    host_commits = 0;
    flushed_records = 0;
    reset_lost_records = 0;
  endtask

  // CTRL.ERR_CLR written with its access phase in the second cycle of an
  // ERROR response: the event wins, STATUS.ERROR stays set and the engine
  // stays stopped until the next ERR_CLR (section 3, CTRL.ERR_CLR; section
  // 6, Rewind).
  task automatic test_err_clr_at_error();
    logic [31:0] value;
    int unsigned seen_before;
    fresh_start();
    quiet_bus();
    cfg_ws_fixed = 1;
    ring_setup(32'h0006_0000, 4, 1'b1);
    apb_write(REG_IRQ_EN, {29'b0, IRQ_ERROR});
    seen_before = seen_count("err_clr_at_error");
    inject_after = 5;
    inject_resp = RESP_ERROR;
    err_clr_on_error = 1'b1;
    push_records(8, 2);
    wait_cycles(80);
    if (err_clr_on_error) begin
      err_clr_on_error = 1'b0;
      mismatch("corner", "ERR_CLR in an ERROR end cycle: no ERROR response to aim at");
    end else begin
      hook_apb_wait();
    end
    if (seen_count("err_clr_at_error") == seen_before)
      mismatch("corner", "ERR_CLR in an ERROR end cycle: never reached");
    else $display("corner err_clr_at_error reached (ERR_CLR setup phase in cycle %0d)", hook_cycle);
    // HBUSREQ falls on the ERROR's end edge and must not rise again.
    wait_cycles(60);
    if (last_rise > hook_cycle)
      mismatch(
          "err_clr_at_error", $sformatf(
          "a transaction started in cycle %0d, after an ERR_CLR that lost to an ERROR", last_rise));
    apb_read(REG_STATUS, value);
    if (!value[2])
      mismatch("err_clr_at_error", "STATUS.ERROR clear, the ERROR of the same cycle lost");
    apb_read(REG_IRQ_STATUS, value);
    if (!value[1]) mismatch("err_clr_at_error", "IRQ_STATUS.ERROR not set");
    apb_read(REG_ERR_ADDR, value);
    // The clear afterwards resumes: the rewound records go out again.
    apb_write(REG_IRQ_STATUS, {29'b0, IRQ_ERROR});
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
    wait_cycles(80);
    apb_read(REG_STATUS, value);
    if (value[2]) mismatch("err_clr_at_error", "STATUS.ERROR still set after a later ERR_CLR");
    sw_consume(100);
    drain_all("ERR_CLR in an ERROR end cycle");
  endtask

  // EN written 0 so that EN is 0 in the cycle in which a pending flush would
  // complete (the cycle after the remainder's last commit): the flush is
  // cancelled without FLUSH_DONE (section 6, Flush).
  task automatic test_en_off_at_flush_done();
    logic [31:0] value;
    int unsigned seen_before;
    fresh_start();
    quiet_bus();
    ring_setup(32'h0007_0000, 4, 1'b1);
    apb_write(REG_IDLE_TIME, 32'd4000);
    apb_write(REG_IRQ_STATUS, 32'h7);
    apb_write(REG_IRQ_EN, {29'b0, IRQ_FLUSH_DONE});
    seen_before = seen_count("flush_done_en_off");
    push_records(3, 2);
    wait_cycles(20);
    en_off_on_flush_done = 1'b1;
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_FLUSH);
    wait_cycles(80);
    if (en_off_on_flush_done) begin
      en_off_on_flush_done = 1'b0;
      mismatch("corner", "EN 0 at flush completion: no flush remainder to aim at");
    end else begin
      hook_apb_wait();
    end
    if (seen_count("flush_done_en_off") == seen_before)
      mismatch("corner", "EN 0 at flush completion: never reached");
    else
      $display("corner flush_done_en_off reached (CTRL EN 0 setup phase in cycle %0d)", hook_cycle);
    apb_read(REG_IRQ_STATUS, value);
    if (value[2]) mismatch("en_off_at_flush_done", "IRQ_STATUS.FLUSH_DONE set with EN 0");
    apb_read(REG_STATUS, value);
    if (value[4]) mismatch("en_off_at_flush_done", "STATUS.FLUSH_PEND still set with EN 0");
    apb_read(REG_CTRL, value);
    apb_write(REG_IDLE_TIME, IDLE_TIME_RESET);
    apb_write(REG_IRQ_EN, 32'h0);
    apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
    sw_consume(100);
    drain_all("EN 0 at flush completion");
  endtask

  // Random traffic with every bus event, flushes, stops, owner switches,
  // FIFO clears and a ring that fills.
  task automatic test_random(int unsigned segments, int unsigned slots);
    logic [31:0] value;
    ring_setup(32'h0010_0000 + 32'h400 * $urandom_range(15, 0), slots, 1'b1);
    apb_write(REG_IRQ_EN, 32'h7);
    apb_write(REG_IRQ_THRESH, $urandom_range(8 * slots, 0));
    sw_auto = 1'b1;
    for (int seg = 0; seg < int'(segments); seg++) begin
      cfg_ws_fixed = -1;
      cfg_ws_max = $urandom_range(4, 0);
      cfg_retry_pm = $urandom_range(1, 0) ? $urandom_range(60, 0) : 0;
      cfg_split_pm = $urandom_range(1, 0) ? $urandom_range(40, 0) : 0;
      cfg_error_pm = $urandom_range(3, 0) == 0 ? $urandom_range(8, 1) : 0;
      cfg_grant_fixed = -1;
      cfg_grant_max = 3;
      cfg_loss_pm = $urandom_range(1, 0) ? $urandom_range(80, 0) : 0;
      cfg_foreign_pm = $urandom_range(300, 0);
      cfg_park = $urandom_range(1, 0);
      cfg_break_pm = $urandom_range(3, 0) == 0 ? $urandom_range(500, 0) : 0;
      cfg_src_mode = 2;
      cfg_src_pm = $urandom_range(1, 0) ? 59 : $urandom_range(400, 5);
      cfg_pair_pm = $urandom_range(200, 0);
      cfg_src_left = 0;
      sw_period = $urandom_range(2, 0) == 0 ? 2000 : $urandom_range(300, 20);
      apb_write(REG_IDLE_TIME, $urandom_range(1, 0) ? $urandom_range(40, 0) : 256);
      for (int burst = 0; burst < 20; burst++) begin
        wait_cycles($urandom_range(600, 50));
        case ($urandom_range(
            9, 0
        ))
          0: apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_FLUSH);
          1: begin
            cfg_seq_running = 1'b1;
            wait_cycles($urandom_range(100, 2));
            cfg_seq_running = 1'b0;
          end
          2: begin
            apb_write(REG_CTRL, CTRL_EN);
            cfg_host_reader = 1'b1;
            wait_cycles($urandom_range(500, 10));
            cfg_host_reader = $urandom_range(1, 0);
            apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
          end
          3: begin
            apb_write(REG_CTRL, CTRL_OWNER);
            wait_cycles($urandom_range(200, 1));
            apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER);
          end
          4: fifo_clear();
          5: begin
            apb_read(REG_STATUS, value);
            if (value[2]) apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
            apb_read(REG_IRQ_STATUS, value);
            apb_write(REG_IRQ_STATUS, value);
          end
          6: begin
            apb_read(REG_FIFO_STAT, value);
            apb_read(REG_WRITTEN, value);
            apb_read(REG_RING_WR, value);
            apb_read(REG_SEQ, value);
          end
          7: apb_write(REG_IRQ_THRESH, $urandom_range(8 * slots, 0));
          default: begin
            apb_read(REG_STATUS, value);
            if (value[2]) apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_ERR_CLR);
          end
        endcase
      end
    end
    sw_stop();
    quiet_bus();
    drain_all($sformatf("random, ring of %0d slots", slots));
  endtask

  // A ring that fills: the FIFO takes the rest, overflows and drops; the
  // DROPPED marks reach memory on the next record.
  task automatic test_ring_full();
    logic [31:0] value;
    quiet_bus();
    ring_setup(32'h0003_0000, 1, 1'b1);
    push_records(90, 3);
    wait_cycles(200);
    apb_read(REG_STATUS, value);
    apb_read(REG_FIFO_STAT, value);
    apb_read(REG_RING_LEVEL, value);
    if (!fifo_overflow) mismatch("ring_full", "the FIFO did not overflow behind a full ring");
    sw_consume(8);
    wait_cycles(100);
    sw_consume(8);
    drain_all("ring full");
  endtask

  // Reset in the middle of a burst and of a register access sequence.
  task automatic test_reset_in_operation();
    quiet_bus();
    cfg_ws_fixed = 2;
    ring_setup(32'h0004_0000, 8, 1'b1);
    push_records(8, 2);
    wait_cycles($urandom_range(40, 20));
    cfg_src_mode = 0;
    reset_dut();
    accepted_pushes = 0;
    drain_commits = 0;
    host_commits = 0;
    flushed_records = 0;
    reset_lost_records = 0;
    ring_setup(32'h0004_0000, 8, 1'b1);
    push_records(20, 5);
    drain_all("reset in operation");
  endtask

  // Register reset values after a reset (section 3): every register read
  // and compared with the reference, restarted at its reset state.
  task automatic read_all_registers();
    logic [31:0] value;
    logic [11:0] regs[15] = '{
        REG_CTRL,
        REG_STATUS,
        REG_IDLE_TIME,
        REG_IRQ_EN,
        REG_IRQ_THRESH,
        REG_IRQ_STATUS,
        REG_RING_BASE,
        REG_RING_SIZE,
        REG_RING_WR,
        REG_RING_RD,
        REG_RING_LEVEL,
        REG_SEQ,
        REG_WRITTEN,
        REG_ERR_ADDR,
        REG_FIFO_STAT
    };
    foreach (regs[i]) apb_read(regs[i], value);
  endtask

  // Resets in operation: during arbitration, in the middle of a burst, in
  // the first and the second cycle of a two-cycle response, during a flush
  // (each aimed at the reference's state) and at random cycles, with traffic
  // and bus events running. Every check of the bench stays on across the
  // reset: the outputs in each cycle after a reset edge are the reset values
  // of section 2, the reference restarts at the reset state, the registers
  // read their reset values, and the engine then drains a new ring fully.
  task automatic test_resets(int unsigned rounds);
    reset_aim_e aims[6] = '{
        AIM_ARB,
        AIM_MID_BURST,
        AIM_RESP_FIRST,
        AIM_RESP_SECOND,
        AIM_FLUSH,
        AIM_RANDOM
    };
    int unsigned epoch, waited;
    fresh_start();
    for (int round = 0; round < int'(rounds); round++) begin
      reset_aim_e aim;
      aim = aims[round%6];
      quiet_bus();
      cfg_ws_fixed = -1;
      cfg_ws_max = $urandom_range(4, 0);
      cfg_grant_fixed = -1;
      cfg_grant_max = 3;
      cfg_loss_pm = $urandom_range(1, 0) ? $urandom_range(60, 0) : 0;
      cfg_foreign_pm = $urandom_range(200, 0);
      cfg_park = $urandom_range(1, 0);
      if (aim == AIM_RESP_FIRST || aim == AIM_RESP_SECOND) begin
        cfg_retry_pm = $urandom_range(40, 5);
        cfg_split_pm = $urandom_range(40, 5);
        cfg_error_pm = $urandom_range(10, 2);
      end else if (aim == AIM_RANDOM) begin
        cfg_retry_pm = $urandom_range(30, 0);
        cfg_split_pm = $urandom_range(30, 0);
      end
      ring_setup(32'h0008_0000 + 32'h400 * $urandom_range(15, 0), $urandom_range(64, 2), 1'b1);
      apb_write(REG_IRQ_EN, 32'h7);
      apb_write(REG_IRQ_THRESH, $urandom_range(16, 0));
      // A flush is what sends the remainder out when a flush is aimed at.
      apb_write(REG_IDLE_TIME, (aim == AIM_FLUSH) ? 32'd4000 : $urandom_range(300, 10));
      cfg_src_mode = 2;
      cfg_src_pm = $urandom_range(120, 20);
      cfg_pair_pm = $urandom_range(150, 0);
      cfg_src_left = 0;
      epoch = reset_epoch;
      aim_random_pm = (aim == AIM_RANDOM) ? 400 : 0;
      reset_aim = aim;
      waited = 0;
      while (reset_epoch == epoch && waited < 40000) begin
        wait_cycles(50);
        waited += 50;
        if (aim == AIM_FLUSH && !in_reset()) begin
          if ($urandom_range(1, 0)) apb_write(REG_CTRL, CTRL_EN | CTRL_OWNER | CTRL_FLUSH);
          else begin
            cfg_seq_running = 1'b1;
            wait_cycles($urandom_range(20, 2));
            cfg_seq_running = 1'b0;
          end
        end
        if (!in_reset()) sw_consume(16);
      end
      if (aim == AIM_RANDOM) begin
        // Random resets go on for a while with the traffic.
        wait_cycles(6000);
        aim_random_pm = 0;
      end
      reset_aim = AIM_NONE;
      if (reset_epoch == epoch)
        mismatch("reset", $sformatf("round %0d: no reset reached (%s)", round, aim.name()));
      while (in_reset()) wait_cycles(1);
      cfg_src_mode = 0;
      cfg_seq_running = 1'b0;
      wait_cycles(2);
      read_all_registers();
      // After the reset the engine starts from scratch on a new ring.
      quiet_bus();
      ring_setup(32'h0009_0000, 8, 1'b1);
      push_records($urandom_range(30, 5), $urandom_range(20, 2));
      drain_all($sformatf("reset round %0d (%s)", round, aim.name()));
    end
  endtask

  // Sustained rate with back-to-back SAMPLE records (one per 17 cycles),
  // W wait states on every beat, the grant 4 cycles after HBUSREQ.
  task automatic measure_rate(int unsigned wait_states);
    longint unsigned start_cycle, start_commits;
    real seconds, rate;
    quiet_bus();
    cfg_ws_fixed = wait_states;
    cfg_grant_fixed = 3;
    ring_setup(32'h0100_0000, 1024, 1'b1);
    apb_write(REG_IDLE_TIME, IDLE_TIME_RESET);
    fifo_max_level = 0;
    burst_latency_max = 0;
    fifo_overflow = 1'b0;
    cfg_src_period = 17;
    cfg_src_left = 0;
    cfg_src_mode = 1;
    wait_cycles(2000);
    fifo_max_level = 0;
    start_cycle = cycle;
    start_commits = drain_commits;
    wait_cycles(17 * 4000);
    seconds = real'(cycle - start_cycle) * CLK_NS * 1.0e-9;
    rate = real'(drain_commits - start_commits) / seconds;
    $display("MEASURE drain_rate ws=%0d records_per_s=%0.0f max_fifo_level=%0d overflow=%0d",
             wait_states, rate, fifo_max_level, fifo_overflow);
    $display("MEASURE drain_latency ws=%0d cycles=%0d limit=91", wait_states, burst_latency_max);
    if (fifo_overflow) mismatch("rate", $sformatf("FIFO overflow at %0d wait states", wait_states));
    if (fifo_max_level > 14)
      mismatch("rate", $sformatf("FIFO level %0d above the bound of 14", fifo_max_level));
    if (burst_latency_max > 91)
      mismatch("rate", $sformatf(
               "burst completed %0d cycles after its eighth push, above 91", burst_latency_max));
    if (rate < 0.99 * 49.152e6 / 17)
      mismatch("rate", $sformatf("%0.0f records/s, below the 2.89 M of the source", rate));
    drain_all($sformatf("rate ws=%0d", wait_states));
  endtask

  // What the engine drains with a source faster than it: the FIFO drops.
  task automatic measure_capacity(int unsigned wait_states);
    longint unsigned start_cycle, start_commits;
    real rate;
    quiet_bus();
    cfg_ws_fixed = wait_states;
    cfg_grant_fixed = 3;
    ring_setup(32'h0200_0000, 1024, 1'b1);
    cfg_src_period = 2;
    cfg_src_left   = 0;
    cfg_src_mode   = 1;
    wait_cycles(1000);
    start_cycle   = cycle;
    start_commits = drain_commits;
    wait_cycles(20000);
    rate = real'(drain_commits - start_commits) / (real'(cycle - start_cycle) * CLK_NS * 1.0e-9);
    $display("MEASURE drain_capacity ws=%0d records_per_s=%0.0f", wait_states, rate);
    drain_all($sformatf("capacity ws=%0d", wait_states));
  endtask

  string required_events[] = '{
      "burst",
      "singles",
      "retry",
      "split",
      "split_regrant",
      "error_response",
      "grant_loss",
      "void",
      "ring_full",
      "fifo_drop",
      "flush_done",
      "stop_flush",
      "owner_switch",
      "err_clr_at_error",
      "flush_done_en_off",
      "break_overlap",
      "break_hwdata",
      "pslverr_r_03c",
      "pslverr_w_004",
      "pslverr_w_018",
      "pslverr_w_024",
      "pslverr_w_038",
      "reset_AIM_ARB",
      "reset_AIM_MID_BURST",
      "reset_AIM_RESP_FIRST",
      "reset_AIM_RESP_SECOND",
      "reset_AIM_FLUSH",
      "reset_AIM_RANDOM",
      "reset_one_cycle"
  };

  bit rate_only;
  int unsigned stim_seed;
  longint unsigned debug_from = 0;
  initial begin
    void'($value$plusargs("debug_from=%d", debug_from));
    no_ref = $test$plusargs("no_ref");
    stim_seed = SEED;
    void'($value$plusargs("stim_seed=%d", stim_seed));
    void'($urandom(stim_seed));
    rate_only = $test$plusargs("rate_only");
    reset_dut();
    if (!rate_only) begin
      test_registers();
      test_diagrams();
      test_ring_full();
      test_clear_in_start_cycle();
      test_err_clr_at_error();
      test_en_off_at_flush_done();
      test_random(40, 2);
      test_random(40, 1);
      test_random(30, 64);
      test_reset_in_operation();
      test_resets(36);
    end
    measure_rate(0);
    measure_rate(4);
    measure_capacity(0);
    measure_capacity(4);
    if (!rate_only) begin
      foreach (seen[name]) $display("seen %s: %0d", name, seen[name]);
      foreach (required_events[i])
      if (!seen.exists(required_events[i]))
        mismatch("coverage", $sformatf("%s never happened", required_events[i]));
    end
    foreach (kind_count[kind]) $display("mismatches %s: %0d", kind, kind_count[kind]);
    if (mismatches == 0) begin
      $display("PASS tb_drain");
    end else begin
      string kinds;
      kinds = "";
      foreach (kind_count[kind]) kinds = {kinds, $sformatf(" %s %0d", kind, kind_count[kind])};
      $display("FAIL tb_drain: %0d mismatches (%s )", mismatches, kinds);
    end
    $finish;
  end


  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("FAIL tb_drain: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

endmodule
