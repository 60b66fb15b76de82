// Companion scenarios of tb_sys, common part: seq_busy_o checked against the
// model, the APB read check of the companion references, an APB write put
// into a given cycle, and host helpers. The references run late in each
// cycle (the negedge plus two steps), when the stimulus of the coming edge is
// set.

localparam time REF_DELAY = 2;
// The design's seq_busy_o of the last cycle and the model's run state of
// the last two cycles, for the seq_busy_o check.
logic        busy_seen_q;
int          state_prev_q;
bit          busy_check_on = 1'b0;
// APB read expected by a companion reference at its setup cycle.
logic [31:0] apb_expect_data;
bit          apb_expect_err;
bit          apb_expect_set;

always @(negedge clk) begin
  int state_now;
  #(REF_DELAY);
  // seq_busy_o of the last cycle: RUNNING then, or RUNNING now after a RUN
  // accepted then. A RUN whose word 0 halts or faults at once leaves no
  // RUNNING cycle to compare with: such a cycle is not checked.
  state_now = elver_model_state();
  if (busy_check_on && model_valid && rst_n && cycle > 2) begin
    bit expect_busy;
    bit unknown;
    expect_busy = state_prev_q == STATE_RUNNING
        || (state_now == STATE_RUNNING && state_prev_q != STATE_RUNNING);
    unknown = state_now != state_prev_q && state_prev_q != STATE_RUNNING
        && (state_now == STATE_ERROR || state_now == STATE_DONE);
    if (!unknown && busy_seen_q !== expect_busy)
      fail_stop($sformatf(
                "seq_busy_o %b in the last cycle, model states %0d then %0d",
                busy_seen_q,
                state_prev_q,
                state_now
                ));
  end
  busy_seen_q  = u_dut.seq_busy;
  state_prev_q = state_now;
end

// Turns the seq_busy_o check on for a companion scenario.
task automatic companion_start();
  busy_check_on = 1'b1;
  state_prev_q  = STATE_IDLE;
  busy_seen_q   = 1'b0;
endtask

// An APB read whose data and PSLVERR a companion reference set at the
// setup cycle (apb_expect_*).
task automatic apb_read_expect(input logic [15:0] addr, input string what,
                               output logic [31:0] rdata);
  bit err;
  apb_expect_set = 1'b0;
  apb(1'b0, addr, '0, rdata, err);
  if (!apb_expect_set) fail($sformatf("APB read %h (%s): no reference value", addr, what));
  else if (err !== apb_expect_err || rdata !== apb_expect_data)
    fail($sformatf(
         "APB read %h (%s): %h PSLVERR %b, reference %h PSLVERR %b",
         addr,
         what,
         rdata,
         err,
         apb_expect_data,
         apb_expect_err
         ));
endtask

// A program over SPI, read back.
task automatic companion_program(input logic [23:0] words[$]);
  spi.load_program(words);
  foreach (words[i]) begin
    logic [23:0] word;
    spi.read_word(i, word);
    if (word !== words[i])
      fail($sformatf("program word %0d reads %h, written %h", i, word, words[i]));
  end
endtask

// RUN over SPI and the wait for the program's end.
task automatic companion_run();
  spi.command(CMD_RUN);
  wait_cycles(2);
  wait_not_running();
endtask

task automatic companion_status(output logic [7:0] status_bytes[STATUS_BYTES],
                                output logic [7:0] summary_byte);
  byte unsigned st [STATUS_BYTES];
  byte unsigned sm;
  spi.read_status(st, sm);
  foreach (st[i]) status_bytes[i] = st[i];
  summary_byte = sm;
endtask

// APB write whose access phase is the given cycle (the setup phase in the
// cycle before), so that it meets an event of a reference.
task automatic apb_write_at(input logic [15:0] addr, input logic [31:0] data,
                            input int unsigned access_cycle);
  @(negedge clk);
  while (cycle + 1 < access_cycle) @(negedge clk);
  if (cycle + 1 != access_cycle)
    fail($sformatf("APB write %h missed cycle %0d", addr, access_cycle));
  apb_psel = 1'b1;
  apb_penable = 1'b0;
  apb_pwrite = 1'b1;
  apb_paddr = addr;
  apb_pwdata = data;
  @(negedge clk);
  apb_penable = 1'b1;
  @(negedge clk);
  apb_psel = 1'b0;
  apb_penable = 1'b0;
endtask
