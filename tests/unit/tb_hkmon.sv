// Unit bench of the housekeeping limit monitor (HK monitor page): random and
// directed record streams and APB traffic against the cycle reference
// tb_hkmon_ref, alarm_o, irq_o, stop_o and every APB output every cycle.
module tb_hkmon;
  import tb_hkmon_ref::*;

  // Readings of the page where it leaves a choice:
  // - PRDATA of a failing read is not compared (the page fixes PSLVERR and
  //   that PRDATA is zero outside the access phase of a read).
  // - The stray access (PSEL and PENABLE high with no setup phase) is not
  //   driven: the bound APB protocol checker forbids it.

  // ------------------------------------------------------------ constants
  localparam int unsigned SEED = 32'h4b5e_0a11;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned REPORTS_PER_KIND = 4;
  localparam logic [3:0] TAG_TS_COARSE = 4'd12;
  localparam logic [3:0] TAG_TS_FINE = 4'd13;
  localparam int unsigned TAGS = 16;
  localparam int unsigned PERSIST_MAX = 15;
  localparam int unsigned SATURATE_SAMPLES = 65_540;
  localparam int signed SIGNED_MIN = -8192;
  localparam int signed SIGNED_MAX = 8191;
  localparam int signed UNSIGNED_MAX = 16383;

  // ------------------------------------------------------------ the DUT
  logic clk = 1'b0;
  logic rst_n;
  logic obs_push, obs_pair_first, obs_pair_second;
  logic [ 3:0] obs_tag;
  logic [31:0] obs_payload;
  logic psel, penable, pwrite, pready, pslverr;
  logic [11:0] paddr;
  logic [31:0] pwdata, prdata;
  logic alarm, irq, stop;

  elver_hkmon_top dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .obs_push_i       (obs_push),
      .obs_pair_first_i (obs_pair_first),
      .obs_pair_second_i(obs_pair_second),
      .obs_tag_i        (obs_tag),
      .obs_payload_i    (obs_payload),
      .apb_psel_i       (psel),
      .apb_penable_i    (penable),
      .apb_pwrite_i     (pwrite),
      .apb_paddr_i      (paddr),
      .apb_pwdata_i     (pwdata),
      .apb_prdata_o     (prdata),
      .apb_pready_o     (pready),
      .apb_pslverr_o    (pslverr),
      .alarm_o          (alarm),
      .irq_o            (irq),
      .stop_o           (stop)
  );

  always #(10_173) clk = ~clk;

  hkmon_model ref_model = new();

  // ---------------------------------------------------------- counters
  longint unsigned cycle = 0;
  int unsigned mismatches = 0;
  int unsigned checks = 0;
  int unsigned kind_count[string];
  int unsigned seen[string];

  function automatic void mismatch(string kind, string text);
    mismatches++;
    if (!kind_count.exists(kind)) kind_count[kind] = 0;
    kind_count[kind]++;
    if (kind_count[kind] <= REPORTS_PER_KIND)
      $display("FAIL tb_hkmon: cycle %0d %s: %s", cycle, kind, text);
  endfunction

  function automatic void saw(string what);
    if (!seen.exists(what)) seen[what] = 0;
    seen[what]++;
  endfunction

  function automatic void check(string kind, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected) mismatch(kind, $sformatf("%h, expected %h", actual, expected));
  endfunction

  // ------------------------------------------------------ configuration
  bit cfg_rst = 1'b1;
  // Random record source: chance per mille of a record in a cycle, of an
  // HK record among them, of a pair push.
  bit cfg_src_on = 1'b0;
  int unsigned cfg_src_pm = 100;
  int unsigned cfg_hk_pm = 700;
  int unsigned cfg_pair_pm = 50;
  int unsigned cfg_near_pm = 900;

  // ----------------------------------------------------- record source
  typedef struct {
    bit push;
    bit pair_first;
    bit pair_second;
    logic [3:0] tag;
    logic [31:0] payload;
  } rec_t;
  localparam rec_t NO_RECORD = '{1'b0, 1'b0, 1'b0, 4'd0, 32'd0};
  rec_t rec_q[$];
  bit pair_second_due = 1'b0;
  rec_t c_rec;
  bit c_rec_from_hook;

  function automatic logic [13:0] code_of(int value);
    return 14'(value);
  endfunction

  function automatic int clamp_value(int value, bit is_signed);
    int lo, hi;
    lo = is_signed ? SIGNED_MIN : 0;
    hi = is_signed ? SIGNED_MAX : UNSIGNED_MAX;
    if (value < lo) return lo;
    if (value > hi) return hi;
    return value;
  endfunction

  // A sample of input i near one of its limits (within the hysteresis band
  // and three codes more), or anywhere in its format.
  function automatic logic [13:0] near_sample(int unsigned input_idx);
    bit sgn;
    int lim, span, value;
    sgn = ref_model.is_signed[input_idx];
    if ($urandom_range(999, 0) >= cfg_near_pm) return 14'($urandom);
    lim =
        value_of($urandom_range(1, 0) ? ref_model.high[input_idx] : ref_model.low[input_idx], sgn);
    span = int'(ref_model.hyst[input_idx]) + 3;
    value = lim + $urandom_range(2 * span, 0) - span;
    return code_of(clamp_value(value, sgn));
  endfunction

  function automatic rec_t hk_record(int unsigned input_idx, logic [13:0] sample);
    return '{1'b1, 1'b0, 1'b0, 4'(8 + input_idx), {18'($urandom), sample}};
  endfunction

  function automatic rec_t random_record();
    rec_t rec;
    int unsigned tag;
    if ($urandom_range(999, 0) < cfg_pair_pm) begin
      // A pair push; sometimes with an HK tag, which is not an HK sample.
      tag = $urandom_range(3, 0) == 0 ? 8 + $urandom_range(3, 0) : TAG_TS_COARSE;
      pair_second_due = 1'b1;
      return '{1'b1, 1'b1, 1'b0, 4'(tag), $urandom};
    end
    if ($urandom_range(999, 0) < cfg_hk_pm) begin
      int unsigned idx;
      idx = $urandom_range(3, 0);
      return hk_record(idx, near_sample(idx));
    end
    tag = $urandom_range(TAGS - 1, 0);
    rec = '{1'b1, 1'b0, 1'b0, 4'(tag), $urandom};
    // Tags 8..11 here are HK samples too; keep them near the limits.
    if (tag >= 8 && tag < 12) rec.payload[13:0] = near_sample(tag - 8);
    return rec;
  endfunction

  function automatic void source_drive();
    if (c_rec_from_hook) return;
    c_rec = NO_RECORD;
    if (cfg_rst) begin
      // A record in a reset cycle has no effect (section 4).
      pair_second_due = 1'b0;
      if ($urandom_range(1, 0)) c_rec = random_record();
      pair_second_due = 1'b0;
      return;
    end
    if (pair_second_due) begin
      pair_second_due = 1'b0;
      c_rec = '{
          1'b1,
          1'b0,
          1'b1,
          $urandom_range(1, 0) ? TAG_TS_FINE : 4'(8 + $urandom_range(3, 0)),
          $urandom
      };
      return;
    end
    if (rec_q.size() > 0) begin
      c_rec = rec_q.pop_front();
      if (c_rec.pair_first) pair_second_due = 1'b1;
      return;
    end
    if (cfg_src_on && $urandom_range(999, 0) < cfg_src_pm) c_rec = random_record();
  endfunction

  // ------------------------------------------------------- APB driver
  typedef struct {
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    // A record pushed in the access cycle of this transfer.
    bit hook;
    rec_t hook_rec;
  } apb_req_t;
  apb_req_t apb_q[$];
  int unsigned apb_issued = 0, apb_completed = 0;
  logic [31:0] apb_res_data[int unsigned];
  bit apb_res_err[int unsigned];
  int apb_phase = 0;  // 0 idle, 1 setup, 2 access
  apb_req_t apb_cur;
  logic [31:0] apb_exp_data;
  bit apb_exp_err;
  // The write whose access phase is the current cycle, for the reference.
  bit c_wr_valid;
  logic [11:0] c_wr_addr;
  logic [31:0] c_wr_data;

  function automatic void apb_drive();
    c_wr_valid = 1'b0;
    c_rec_from_hook = 1'b0;
    if (cfg_rst) begin
      if (apb_phase != 0) begin
        apb_res_data[apb_completed] = 'x;
        apb_res_err[apb_completed]  = 1'b1;
        apb_completed++;
      end
      apb_phase = 0;
      psel = 1'b0;
      penable = 1'b0;
      return;
    end
    if (apb_phase == 1) begin
      apb_phase = 2;
      penable = 1'b1;
      c_wr_valid = apb_cur.write && !apb_exp_err;
      c_wr_addr = apb_cur.addr;
      c_wr_data = apb_cur.data;
      if (apb_cur.hook) begin
        c_rec = apb_cur.hook_rec;
        c_rec_from_hook = 1'b1;
      end
      return;
    end
    if (apb_phase == 2) begin
      apb_phase = 0;
      apb_completed++;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = $urandom_range(1, 0);
    paddr = 12'($urandom);
    pwdata = $urandom;
    if (apb_q.size() > 0) begin
      apb_cur = apb_q.pop_front();
      apb_phase = 1;
      psel = 1'b1;
      pwrite = apb_cur.write;
      paddr = apb_cur.addr;
      pwdata = apb_cur.write ? apb_cur.data : $urandom;
      // Errors and read data are decided in the setup cycle.
      ref_model.access(apb_cur.write, apb_cur.addr, apb_exp_data, apb_exp_err);
      if (apb_exp_err) saw(apb_cur.write ? "pslverr_write" : "pslverr_read");
    end
  endfunction

  // APB outputs of the current cycle; phase 1 means the cycle before was a
  // setup phase, so this is its access phase.
  function automatic void apb_check();
    if (apb_phase == 1) begin
      check("pready", pready, 1'b1);
      check("pslverr", pslverr, apb_exp_err);
      if (!apb_cur.write && !apb_exp_err)
        check($sformatf("read %h", apb_cur.addr), prdata, apb_exp_data);
      if (apb_cur.write) check("prdata_write", prdata, '0);
      apb_res_data[apb_completed] = prdata;
      apb_res_err[apb_completed]  = pslverr;
    end else begin
      check("pready_idle", pready, 1'b0);
      check("pslverr_idle", pslverr, 1'b0);
      check("prdata_idle", prdata, '0);
    end
  endfunction

  event cycle_done;

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(cycle_done);
  endtask

  task automatic apb_xfer(bit write, logic [11:0] addr, logic [31:0] data, bit hook, rec_t hook_rec,
                          output logic [31:0] rdata, output bit err);
    int unsigned id;
    id = apb_issued++;
    apb_q.push_back('{write, addr, data, hook, hook_rec});
    while (apb_completed <= id) @(cycle_done);
    rdata = apb_res_data[id];
    err   = apb_res_err[id];
    apb_res_data.delete(id);
    apb_res_err.delete(id);
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b1, addr, data, 1'b0, NO_RECORD, rdata, err);
  endtask

  // A write with a record pushed in its access cycle.
  task automatic apb_write_at(logic [11:0] addr, logic [31:0] data, rec_t rec);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b1, addr, data, 1'b1, rec, rdata, err);
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    apb_xfer(1'b0, addr, '0, 1'b0, NO_RECORD, rdata, err);
  endtask

  // A read with a record pushed in its access cycle (the read returns the
  // value of its setup cycle).
  task automatic apb_read_at(logic [11:0] addr, rec_t rec);
    logic [31:0] rdata;
    bit err;
    apb_xfer(1'b0, addr, '0, 1'b1, rec, rdata, err);
  endtask

  // ---------------------------------------------------- one cycle
  // Inputs of the cycle before the edge being processed.
  bit p_rst = 1'b0;
  rec_t p_rec = NO_RECORD;
  bit p_wr_valid = 1'b0;
  logic [11:0] p_wr_addr = '0;
  logic [31:0] p_wr_data = '0;
  bit reset_seen = 1'b0;
  bit p_stop = 1'b0;

  function automatic void note_events();
    for (int b = 0; b < LIMITS; b++) begin
      string side, format;
      side   = (b >= HK_INPUTS) ? "hi" : "lo";
      format = ref_model.is_signed[b%HK_INPUTS] ? "signed" : "unsigned";
      if (ref_model.ev_onset[b]) saw($sformatf("onset_%s%0d_%s", side, b % HK_INPUTS, format));
    end
    if (ref_model.ev_onset != '0 && ref_model.persist[0] == PERSIST_MAX) saw("onset_persist_16");
    if ($countones(ref_model.ev_onset & ref_model.stop_en_prev) > 1) saw("stop_two_onsets");
    if (ref_model.ev_short != '0) saw("persistence_short");
    if (ref_model.ev_end != '0) saw("violation_end");
    if (ref_model.ev_w1c_kept != '0) saw("w1c_kept");
    if (ref_model.ev_peak_clear_sample) saw("peak_clear_sample");
    if (ref_model.ev_count_clear_sample) saw("count_clear_sample");
    if (ref_model.ev_saturated) saw("count_saturated");
  endfunction

  function automatic void step();
    cycle++;
    // The edge that starts this cycle.
    ref_model.edge_step(p_rst, p_rec.push, p_rec.pair_first, p_rec.pair_second, p_rec.tag,
                        p_rec.payload, p_wr_valid, p_wr_addr, p_wr_data);
    if (!p_rst) reset_seen = 1'b1;
    note_events();
    // Outputs of this cycle against the reference, from the first reset
    // edge on (the state before it is random).
    if (reset_seen) begin
      check("alarm_o", alarm, ref_model.alarm_o);
      check("irq_o", irq, ref_model.irq_o);
      check("stop_o", stop, ref_model.stop_o);
      if (p_rst) apb_check();
      else begin
        check("reset_pready", pready, 1'b0);
        check("reset_pslverr", pslverr, 1'b0);
        check("reset_prdata", prdata, '0);
      end
      if (stop && p_stop) saw("stop_two_records");
      if (stop) saw("stop_pulse");
      if (irq) saw("irq_high");
      if (alarm && !irq) saw("irq_masked");
    end
    p_stop = stop;

    // Inputs of this cycle.
    rst_n  = !cfg_rst;
    apb_drive();
    source_drive();
    obs_push = c_rec.push;
    obs_pair_first = c_rec.pair_first;
    obs_pair_second = c_rec.pair_second;
    obs_tag = c_rec.push ? c_rec.tag : 4'($urandom);
    obs_payload = c_rec.push ? c_rec.payload : $urandom;

    p_rst = rst_n;
    p_rec = c_rec;
    p_wr_valid = c_wr_valid;
    p_wr_addr = c_wr_addr;
    p_wr_data = c_wr_data;
  endfunction

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    obs_push = 1'b0;
    obs_pair_first = 1'b0;
    obs_pair_second = 1'b0;
    obs_tag = '0;
    obs_payload = '0;
    c_rec = NO_RECORD;
    c_rec_from_hook = 1'b0;
    forever begin
      @(negedge clk);
      step();
      ->cycle_done;
    end
  end

  // ------------------------------------------------------ test helpers
  function automatic logic [11:0] input_reg(int unsigned input_idx, logic [11:0] ofs);
    return INPUT_BASE + 12'(input_idx) * INPUT_STRIDE + ofs;
  endfunction

  task automatic reset_dut();
    cfg_rst = 1'b1;
    wait_cycles($urandom_range(4, 1));
    cfg_rst = 1'b0;
    wait_cycles(1);
  endtask

  task automatic push_now(rec_t rec);
    rec_q.push_back(rec);
    while (rec_q.size() > 0) @(cycle_done);
  endtask

  // An HK sample of input i, then 0 .. gap_max idle or other cycles.
  task automatic push_hk(int unsigned input_idx, int value, int unsigned gap_max);
    rec_q.push_back(hk_record(input_idx, code_of(value)));
    for (int k = $urandom_range(gap_max, 0); k > 0; k--) begin
      case ($urandom_range(
          3, 0
      ))
        0: rec_q.push_back('{1'b1, 1'b0, 1'b0, 4'($urandom_range(7, 0)), $urandom});
        1: rec_q.push_back('{1'b1, 1'b1, 1'b0, 4'(8 + input_idx), {18'd0, code_of(value)}});
        default: rec_q.push_back(NO_RECORD);
      endcase
    end
    while (rec_q.size() > 0) @(cycle_done);
  endtask

  task automatic set_input(int unsigned input_idx, bit sgn, int unsigned persist, int low_value,
                           int high_value, int unsigned hyst_value);
    apb_write(input_reg(input_idx, OFS_CFG), {23'b0, sgn, 4'b0, 4'(persist)});
    apb_write(input_reg(input_idx, OFS_LOW), {18'($urandom), code_of(low_value)});
    apb_write(input_reg(input_idx, OFS_HIGH), {18'($urandom), code_of(high_value)});
    apb_write(input_reg(input_idx, OFS_HYST), {18'($urandom), 14'(hyst_value)});
  endtask

  task automatic read_input(int unsigned input_idx);
    logic [31:0] value;
    // PADDR[1:0] is ignored (section 5).
    for (int r = 0; r < 8; r++)
      apb_read(input_reg(input_idx, 12'(4 * r)) | 12'($urandom_range(3, 0)), value);
  endtask

  task automatic read_globals();
    logic [31:0] value;
    for (int r = 0; r < 5; r++) apb_read(12'(4 * r) | 12'($urandom_range(3, 0)), value);
  endtask

  // ------------------------------------------------------ directed tests
  // Reset values, read and write of every register, PSLVERR (section 5).
  task automatic test_registers();
    logic [31:0] value;
    bit err;
    logic [11:0] unmapped[10] = '{
        12'h014,
        12'h018,
        12'h020,
        12'h0FC,
        12'h080,
        12'h180,
        12'h184,
        12'h800,
        12'hFFC,
        12'h200
    };
    reset_dut();
    read_globals();
    for (int i = 0; i < HK_INPUTS; i++) read_input(i);
    foreach (unmapped[k]) begin
      apb_xfer(1'b0, unmapped[k], '0, 1'b0, NO_RECORD, value, err);
      apb_xfer(1'b1, unmapped[k], 32'hffff_ffff, 1'b0, NO_RECORD, value, err);
    end
    // RO registers refuse writes and keep their value.
    apb_write(REG_ACTIVE, 32'hffff_ffff);
    for (int i = 0; i < HK_INPUTS; i++) begin
      apb_write(input_reg(i, OFS_LAST), 32'hffff_ffff);
      apb_write(input_reg(i, OFS_PEAK), 32'hffff_ffff);
      apb_write(input_reg(i, OFS_VCOUNT), 32'hffff_ffff);
    end
    // Every RW register all ones, then random, with PADDR[1:0] set.
    for (int pass = 0; pass < 3; pass++) begin
      for (int r = 2; r < 5; r++) apb_write(12'(4 * r) | 12'(pass), pass == 0 ? '1 : $urandom);
      for (int i = 0; i < HK_INPUTS; i++)
      for (int r = 0; r < 4; r++)
      apb_write(input_reg(i, 12'(4 * r)) | 12'(pass), pass == 0 ? '1 : $urandom);
      read_globals();
      for (int i = 0; i < HK_INPUTS; i++) read_input(i);
    end
    // W1C and W1 on a quiet block, and reads of CLEAR.
    apb_write(REG_ALARM, 32'hffff_ffff);
    for (int i = 0; i < HK_INPUTS; i++) apb_write(input_reg(i, OFS_CLEAR), 32'hffff_ffff);
    read_globals();
    for (int i = 0; i < HK_INPUTS; i++) read_input(i);
    saw("registers");
    reset_dut();
    read_globals();
    for (int i = 0; i < HK_INPUTS; i++) read_input(i);
  endtask

  // Both limits of every input in both formats: persistence 1, then 16
  // broken one sample short before a run of 16 (section 6).
  task automatic test_persistence();
    for (int sgn = 0; sgn < 2; sgn++) begin
      reset_dut();
      apb_write(REG_IRQ_EN, 32'h0000_00ff);
      apb_write(REG_STOP_EN, 32'h0000_00ff);
      for (int i = 0; i < HK_INPUTS; i++) begin
        int low_value, high_value, mid;
        low_value = sgn ? -1000 + 37 * i : 2000 + 37 * i;
        high_value = sgn ? 1500 - 11 * i : 9000 - 11 * i;
        mid = (low_value + high_value) / 2;
        for (int hi_side = 0; hi_side < 2; hi_side++) begin
          int bad, edge_ok;
          int unsigned bit_index;
          bit_index = limit_index(i, hi_side);
          bad = hi_side ? high_value + 1 : low_value - 1;
          edge_ok = hi_side ? high_value : low_value;
          set_input(i, sgn, 0, low_value, high_value, 0);
          apb_write(REG_LIM_EN, 32'(1) << bit_index);
          // P = 1: a sample at the limit does not violate, one past it does.
          push_hk(i, edge_ok, 3);
          push_hk(i, bad, 3);
          push_hk(i, mid, 3);
          apb_write(REG_ALARM, 32'(1) << bit_index);
          // P = 16: fifteen violations then a sample inside; then sixteen.
          apb_write(input_reg(i, OFS_CFG), {23'b0, 1'(sgn), 4'b0, 4'(PERSIST_MAX)});
          for (int k = 0; k < 15; k++) push_hk(i, bad - (hi_side ? -k : k), 4);
          push_hk(i, mid, 2);
          for (int k = 0; k < 16; k++) push_hk(i, bad, 4);
          push_hk(i, mid, 2);
          read_globals();
          read_input(i);
          apb_write(REG_LIM_EN, 32'h0);
          apb_write(REG_ALARM, 32'hff);
        end
      end
    end
  endtask

  // The page's two diagrams: onset with P = 2 every 17 cycles, then the end
  // of the violation with HIGH 1000, HYST 10 and a W1C while active and
  // after the end; then re-arm and a second onset.
  task automatic test_hysteresis();
    reset_dut();
    apb_write(REG_IRQ_EN, 32'h10);
    apb_write(REG_STOP_EN, 32'h10);
    set_input(0, 1'b0, 1, 0, 1000, 10);
    apb_write(REG_LIM_EN, 32'h10);
    rec_q.push_back(hk_record(0, 14'd1200));
    for (int k = 0; k < 16; k++) rec_q.push_back(NO_RECORD);
    rec_q.push_back(hk_record(0, 14'd1300));
    for (int k = 0; k < 16; k++) rec_q.push_back(NO_RECORD);
    while (rec_q.size() > 0) @(cycle_done);
    push_hk(0, 995, 2);
    apb_write(REG_ALARM, 32'h10);
    push_hk(0, 1005, 2);
    push_hk(0, 991, 2);
    push_hk(0, 990, 0);
    apb_write(REG_ALARM, 32'h10);
    read_globals();
    // Re-arm: a new onset needs P = 2 violations in a row again.
    push_hk(0, 1001, 3);
    push_hk(0, 995, 3);
    push_hk(0, 1001, 3);
    push_hk(0, 1001, 3);
    read_globals();
    // Signed low limit with hysteresis around negative values.
    set_input(2, 1'b1, 0, -200, 3000, 50);
    apb_write(REG_LIM_EN, 32'h14);
    push_hk(2, -201, 2);
    push_hk(2, -160, 2);
    push_hk(2, -150, 2);
    push_hk(2, -250, 2);
    push_hk(2, -100, 2);
    // A band past the format's range: no sample is back inside.
    set_input(3, 1'b0, 0, 16000, 16383, 1000);
    apb_write(REG_LIM_EN, 32'h08);
    push_hk(3, 10, 2);
    push_hk(3, 16383, 2);
    apb_write(REG_LIM_EN, 32'h0);
    push_hk(3, 16383, 2);
    read_globals();
  endtask

  // A W1C of a flag in the cycle of its onset, while the violation is
  // active, and in the cycle of the sample that ends it (section 6, same
  // cycle rules); a counter CLEAR and a peak CLEAR against a sample.
  task automatic test_same_cycle();
    reset_dut();
    set_input(1, 1'b0, 0, 100, 200, 5);
    apb_write(REG_LIM_EN, 32'h22);
    apb_write(REG_STOP_EN, 32'h20);
    apb_write_at(REG_ALARM, 32'hff, hk_record(1, 14'd300));
    push_hk(1, 210, 2);
    apb_write_at(REG_ALARM, 32'h20, hk_record(1, 14'd201));
    apb_write_at(REG_ALARM, 32'h20, hk_record(1, 14'd195));
    apb_write(REG_ALARM, 32'h20);
    read_globals();
    // STOP_EN written in the onset cycle: the old value decides.
    apb_write_at(REG_STOP_EN, 32'h00, hk_record(1, 14'd250));
    push_hk(1, 150, 2);
    apb_write_at(REG_STOP_EN, 32'h20, hk_record(1, 14'd250));
    push_hk(1, 150, 2);
    // IRQ_EN written in the onset cycle: the new value drives irq_o.
    apb_write(REG_ALARM, 32'hff);
    apb_write_at(REG_IRQ_EN, 32'h20, hk_record(1, 14'd260));
    apb_write(REG_IRQ_EN, 32'h00);
    apb_write(REG_IRQ_EN, 32'h20);
    // LIM_EN cleared by a write in a sample's cycle.
    push_hk(1, 150, 2);
    apb_write_at(REG_LIM_EN, 32'h00, hk_record(1, 14'd260));
    apb_write(REG_ALARM, 32'hff);
    // LOW written in a sample's cycle: the old limit decides.
    apb_write(REG_LIM_EN, 32'h22);
    apb_write_at(input_reg(1, OFS_LOW), 32'd50, hk_record(1, 14'd80));
    push_hk(1, 80, 2);
    push_hk(1, 40, 2);
    // Counter and peak clears with and without a sample.
    apb_write_at(input_reg(1, OFS_CLEAR), 32'h1, hk_record(1, 14'd10));
    apb_write_at(input_reg(1, OFS_CLEAR), 32'h2, hk_record(1, 14'd400));
    apb_write_at(input_reg(1, OFS_CLEAR), 32'h3, hk_record(2, 14'd400));
    apb_write_at(input_reg(1, OFS_CLEAR), 32'h4, hk_record(1, 14'd123));
    push_hk(1, 7000, 2);
    push_hk(1, 3, 2);
    read_input(1);
    apb_write(input_reg(1, OFS_CLEAR), 32'h4);
    read_input(1);
    apb_write_at(input_reg(1, OFS_CLEAR), 32'h7, hk_record(0, 14'd123));
    read_input(1);
    // Reads in a sample's cycle return the value before the sample.
    apb_read_at(input_reg(1, OFS_LAST), hk_record(1, 14'd77));
    apb_read_at(input_reg(1, OFS_VCOUNT), hk_record(1, 14'd900));
    apb_read_at(input_reg(1, OFS_PEAK), hk_record(1, 14'd1));
    apb_read_at(REG_ALARM, hk_record(1, 14'd2000));
    // Peak hold in two's complement, then a format change without a clear.
    apb_write(input_reg(1, OFS_CFG), 32'h100);
    apb_write(input_reg(1, OFS_CLEAR), 32'h4);
    push_hk(1, -5, 1);
    push_hk(1, 5, 1);
    push_hk(1, -8192, 1);
    push_hk(1, 8191, 1);
    read_input(1);
    apb_write(input_reg(1, OFS_CFG), 32'h000);
    push_hk(1, 9000, 1);
    push_hk(1, 100, 1);
    read_input(1);
  endtask

  // Every counter to 0xFFFF and past it: LOW above HIGH, so every sample
  // violates both limits of its input.
  task automatic test_saturation();
    logic [31:0] value;
    reset_dut();
    for (int i = 0; i < HK_INPUTS; i++) set_input(i, 1'b0, $urandom_range(15, 0), 16383, 0, 0);
    apb_write(REG_LIM_EN, 32'hff);
    for (int k = 0; k < SATURATE_SAMPLES; k++) begin
      for (int i = 0; i < HK_INPUTS; i++) rec_q.push_back(hk_record(i, 14'(100 + k % 5000)));
      while (rec_q.size() > 64) @(cycle_done);
    end
    while (rec_q.size() > 0) @(cycle_done);
    for (int i = 0; i < HK_INPUTS; i++) apb_read(input_reg(i, OFS_VCOUNT), value);
    apb_write_at(input_reg(2, OFS_CLEAR), 32'h3, hk_record(2, 14'd50));
    apb_write(input_reg(3, OFS_CLEAR), 32'h1);
    for (int i = 0; i < HK_INPUTS; i++) apb_read(input_reg(i, OFS_VCOUNT), value);
  endtask

  // Stop pulses and the interrupt mask, records back to back (section 7).
  task automatic test_stop_irq();
    reset_dut();
    for (int i = 0; i < HK_INPUTS; i++) set_input(i, 1'b0, 0, 1000, 2000, 0);
    apb_write(REG_LIM_EN, 32'hff);
    apb_write(REG_STOP_EN, 32'h5a);
    apb_write(REG_IRQ_EN, 32'h0f);
    // Two onsets of one record: one pulse. Onsets in consecutive cycles.
    rec_q.push_back(hk_record(0, 14'd500));
    rec_q.push_back(hk_record(1, 14'd500));
    rec_q.push_back(hk_record(2, 14'd3000));
    rec_q.push_back(hk_record(3, 14'd3000));
    rec_q.push_back(hk_record(1, 14'd500));
    while (rec_q.size() > 0) @(cycle_done);
    wait_cycles(3);
    read_globals();
    // LOW above HIGH: one record violates both limits of HK2, one pulse.
    set_input(2, 1'b0, 0, 3000, 100, 0);
    apb_write(REG_LIM_EN, 32'h00);
    apb_write(REG_LIM_EN, 32'hff);
    apb_write(REG_STOP_EN, 32'h44);
    push_hk(2, 1000, 3);
    read_globals();
    for (int m = 0; m < 8; m++) begin
      apb_write(REG_IRQ_EN, 32'(1) << m);
      apb_write(REG_IRQ_EN, 32'h0);
    end
    apb_write(REG_LIM_EN, 32'h0);
    apb_write(REG_ALARM, 32'hff);
    apb_write(REG_LIM_EN, 32'hff);
    read_globals();
  endtask

  // Random configurations, streams and register traffic, with resets.
  task automatic test_random(int unsigned segments);
    logic [31:0] value;
    for (int seg = 0; seg < segments; seg++) begin
      if (seg % 8 == 0) reset_dut();
      for (int i = 0; i < HK_INPUTS; i++) begin
        int center, width;
        bit sgn;
        sgn = $urandom_range(1, 0);
        center = sgn ? $urandom_range(12000, 0) - 6000 : $urandom_range(14000, 1000);
        width = $urandom_range(3, 0) == 0 ? -$urandom_range(40, 0) : $urandom_range(400, 0);
        set_input(i, sgn, $urandom_range(1, 0) ? $urandom_range(3, 0) : $urandom_range(15, 0),
                  clamp_value(center - width / 2, sgn), clamp_value(center + width / 2, sgn),
                  $urandom_range(3, 0) == 0 ? 0 : $urandom_range(30, 0));
      end
      apb_write(REG_LIM_EN, $urandom);
      apb_write(REG_IRQ_EN, $urandom);
      apb_write(REG_STOP_EN, $urandom);
      cfg_src_pm  = $urandom_range(1, 0) ? $urandom_range(1000, 500) : $urandom_range(200, 20);
      cfg_pair_pm = $urandom_range(100, 0);
      cfg_hk_pm   = $urandom_range(1000, 500);
      cfg_src_on  = 1'b1;
      for (int op = 0; op < 60; op++) begin
        int unsigned idx;
        idx = $urandom_range(3, 0);
        case ($urandom_range(
            11, 0
        ))
          0: apb_write(REG_ALARM, $urandom);
          1: apb_write(input_reg(idx, OFS_CLEAR), $urandom);
          2: apb_write(REG_LIM_EN, $urandom);
          3: apb_write(REG_IRQ_EN, $urandom);
          4: apb_write(REG_STOP_EN, $urandom);
          5: apb_write(input_reg(idx, OFS_CFG), $urandom);
          6: apb_write(input_reg(idx, 12'(4 * $urandom_range(3, 1))), $urandom);
          7: read_globals();
          8: read_input(idx);
          9: apb_read($urandom_range(1, 0) ? 12'($urandom) : 12'($urandom) & 12'h1FF, value);
          10: begin
            // Reset in operation, with the source running, sometimes in
            // the setup or the access phase of a write.
            if ($urandom_range(1, 0)) begin
              apb_q.push_back('{1'b1, 12'(4 * $urandom_range(4, 0)), $urandom, 1'b0, NO_RECORD});
              apb_issued++;
              wait_cycles($urandom_range(2, 1));
              saw("reset_in_transfer");
            end
            cfg_rst = 1'b1;
            wait_cycles($urandom_range(3, 1));
            cfg_rst = 1'b0;
            saw("reset_in_operation");
          end
          default: wait_cycles($urandom_range(200, 1));
        endcase
      end
      cfg_src_on = 1'b0;
    end
  endtask

  // ------------------------------------------------------ test sequence
  string required_events[] = '{
      "registers",
      "pslverr_read",
      "pslverr_write",
      "onset_lo0_unsigned",
      "onset_lo1_unsigned",
      "onset_lo2_unsigned",
      "onset_lo3_unsigned",
      "onset_hi0_unsigned",
      "onset_hi1_unsigned",
      "onset_hi2_unsigned",
      "onset_hi3_unsigned",
      "onset_lo0_signed",
      "onset_lo1_signed",
      "onset_lo2_signed",
      "onset_lo3_signed",
      "onset_hi0_signed",
      "onset_hi1_signed",
      "onset_hi2_signed",
      "onset_hi3_signed",
      "onset_persist_16",
      "persistence_short",
      "violation_end",
      "w1c_kept",
      "peak_clear_sample",
      "count_clear_sample",
      "count_saturated",
      "stop_pulse",
      "stop_two_records",
      "stop_two_onsets",
      "irq_high",
      "irq_masked",
      "reset_in_operation",
      "reset_in_transfer"
  };

  initial begin
    int unsigned stim_seed;
    stim_seed = SEED;
    void'($value$plusargs("stim_seed=%d", stim_seed));
    void'($urandom(stim_seed));
    wait_cycles(3);
    test_registers();
    test_persistence();
    test_hysteresis();
    test_same_cycle();
    test_stop_irq();
    test_saturation();
    test_random(40);
    reset_dut();
    foreach (seen[name]) $display("seen %s: %0d", name, seen[name]);
    foreach (required_events[i])
    if (!seen.exists(required_events[i]))
      mismatch("coverage", $sformatf("%s never happened", required_events[i]));
    foreach (kind_count[kind]) $display("mismatches %s: %0d", kind, kind_count[kind]);
    $display("tb_hkmon: %0d cycles, %0d checks", cycle, checks);
    if (mismatches == 0 && checks > 0) begin
      $display("PASS tb_hkmon");
      $finish;
    end else begin
      $display("FAIL tb_hkmon: %0d mismatches", mismatches);
      $fatal(1, "tb_hkmon failed");
    end
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $display("FAIL tb_hkmon: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "tb_hkmon hung");
  end

endmodule
