// JTAG host side of tb_sys: IR and DR scans and CMD frames through the JTAG
// adapter model, and the host commands over JTAG. The scans run in one
// server process, so that the adapter's tasks have one call site each: the
// simulator's compiler inlines a task at every call site, and its gate
// optimization of one process holding hundreds of inlined scans grows with
// the square of that process's size.

localparam logic [3:0] INSTR_IDCODE = 4'h1;
localparam logic [3:0] INSTR_CMD = 4'h2;
localparam logic [3:0] INSTR_STATUS = 4'h3;
localparam logic [3:0] ST_CAPTURE_DR = 4'h6;

typedef enum int {
  JOP_IR,
  JOP_FRAME,
  JOP_DR,
  JOP_TRST_STEP
} jtag_op_e;

jtag_op_e jreq_op;
logic [3:0] jreq_ir;
logic [7:0] jreq_tx[$];
int unsigned jreq_extra;
int unsigned jreq_align;
int jreq_trst;
logic [7:0] jreq_rx[$];
logic jreq_bits[$];
logic jreq_out[$];
int unsigned jreq_count = 0;
int unsigned jdone_count = 0;
int capture_index;
// Pauses per thousand bits in CMD frames.
int unsigned pause_per_mille = 25;

function automatic logic [7:0] byte_of(input logic bits[$], input int unsigned first);
  logic [7:0] value;
  value = 8'd0;
  for (int i = 0; i < 8; i++) if (first + i < bits.size()) value[i] = bits[first+i];
  return value;
endfunction

// One CMD frame of whole bytes (extra_bits more TDI bits, for a mid-byte
// end); the TDO bytes at the adapter must be the bytes taken at the
// tx_loads. align_at: the Capture-DR rise in that core cycle (0: free).
// trst_in_bit >= 0: TRST_N pulsed before that shifted bit.
task automatic jtag_frame_serve(input logic [7:0] tx[$], input int unsigned extra_bits,
                                input int unsigned align_at, input int trst_in_bit,
                                output logic [7:0] rx[$]);
  logic bits[$];
  logic pauses[$];
  logic out[$];
  bits.delete();
  pauses.delete();
  foreach (tx[n]) for (int i = 0; i < 8; i++) bits.push_back(tx[n][i]);
  repeat (extra_bits) bits.push_back(1'($urandom));
  // A pause now and then, mid-byte or at a byte boundary: it must change
  // nothing at the command port.
  foreach (bits[i]) pauses.push_back($urandom_range(999) < pause_per_mille);
  u_drv.begin_seq();
  u_drv.dr_scan(bits, pauses, 1'b0, capture_index);
  if (align_at != 0) begin
    u_drv.align_index = capture_index;
    u_drv.align_cycle = align_at;
    u_drv.align_offset_ps = CLK_PS / 4 + longint'($urandom_range(32'(CLK_PS / 2)));
  end
  if (trst_in_bit >= 0) begin
    u_drv.trst_before = u_drv.shift_index[trst_in_bit];
    u_drv.trst_toggle = 1'($urandom);
    u_drv.walk = 4'hF;
  end
  u_drv.run_seq();
  if (align_at != 0 && u_drv.align_missed) fail("JTAG rise could not be aligned");
  u_drv.align_missed = 1'b0;
  rx.delete();
  if (trst_in_bit >= 0) return;
  u_drv.shifted_out(out);
  for (int n = 0; n < tx.size(); n++) begin
    rx.push_back(byte_of(out, 8 * n));
    if (rx[n] !== jtag_taken[n])
      fail($sformatf("TDO byte %0d is %h, the byte taken was %h", n, rx[n], jtag_taken[n]));
  end
endtask

initial begin
  forever begin
    wait (jreq_count != jdone_count);
    case (jreq_op)
      JOP_IR: begin
        u_drv.begin_seq();
        u_drv.ir_scan(jreq_ir);
        u_drv.run_seq();
        if (j_instr != jreq_ir) fail("IR scan did not load the reference");
      end
      JOP_FRAME: jtag_frame_serve(jreq_tx, jreq_extra, jreq_align, jreq_trst, jreq_rx);
      JOP_DR: begin
        logic no_pause[$];
        u_drv.begin_seq();
        if (jreq_trst > 0) u_drv.walk = 4'hF;
        u_drv.dr_scan(jreq_bits, no_pause, 1'b0, capture_index);
        u_drv.run_seq();
        u_drv.shifted_out(jreq_out);
      end
      default: begin
        // TRST_N pulsed (TCK toggling) before one step from Test-Logic-Reset.
        u_drv.trst_before = 0;
        u_drv.trst_toggle = 1'b1;
        u_drv.begin_seq();
        u_drv.walk = 4'hF;
        u_drv.step(1'b1, 1'b0);
        u_drv.run_seq();
      end
    endcase
    jdone_count = jdone_count + 1;
  end
end

task automatic jtag_call();
  jreq_count = jreq_count + 1;
  wait (jdone_count == jreq_count);
endtask

task automatic jtag_ir(input logic [3:0] code);
  jreq_op = JOP_IR;
  jreq_ir = code;
  jtag_call();
endtask

task automatic jtag_frame_ex(input logic [7:0] tx[$], input int unsigned extra_bits,
                             input int unsigned align_at, input int trst_in_bit,
                             output logic [7:0] rx[$]);
  jreq_op = JOP_FRAME;
  jreq_tx = tx;
  jreq_extra = extra_bits;
  jreq_align = align_at;
  jreq_trst = trst_in_bit;
  jtag_call();
  rx = jreq_rx;
endtask

task automatic jtag_frame(input logic [7:0] tx[$], output logic [7:0] rx[$]);
  jtag_frame_ex(tx, 0, 0, -1, rx);
endtask

// A DR scan of bits under the current instruction (from_reset: the
// adapter walks from Test-Logic-Reset); out gets the TDO bits.
task automatic jtag_dr(input logic bits[$], input bit from_reset, output logic out[$]);
  jreq_op   = JOP_DR;
  jreq_bits = bits;
  jreq_trst = from_reset ? 1 : 0;
  jtag_call();
  out = jreq_out;
endtask

task automatic jtag_trst_step();
  jreq_op = JOP_TRST_STEP;
  jtag_call();
endtask

// ------------------------------------------------- host commands
logic [7:0] tx_bytes[$];
logic [7:0] rx_bytes[$];
// READ_STATUS over JTAG: status bytes 0..9 and the summary.
logic [7:0] status[10];
logic [7:0] summary;

task automatic frame_of(input logic [7:0] command, input int unsigned length);
  tx_bytes.delete();
  tx_bytes.push_back(command);
  repeat (length - 1) tx_bytes.push_back(8'($urandom));
endtask

task automatic write_word(input logic [5:0] address, input logic [23:0] word);
  tx_bytes = '{CMD_WRITE_WORD, 8'(address), word[23:16], word[15:8], word[7:0]};
  jtag_frame(tx_bytes, rx_bytes);
endtask

task automatic check_word(input logic [5:0] address, input logic [23:0] word);
  tx_bytes = '{CMD_READ_WORD, 8'(address), 8'h00, 8'h00, 8'h00, 8'h00};
  jtag_frame(tx_bytes, rx_bytes);
  if ({rx_bytes[3], rx_bytes[4], rx_bytes[5]} !== word)
    fail($sformatf(
         "READ_WORD %0d: %h%h%h, written %h", address, rx_bytes[3], rx_bytes[4], rx_bytes[5], word
         ));
endtask

task automatic load_program(input logic [23:0] words[$]);
  foreach (words[i]) write_word(6'(i), words[i]);
  foreach (words[i]) check_word(6'(i), words[i]);
endtask

task automatic read_status();
  frame_of(CMD_READ_STATUS, 12);
  jtag_frame(tx_bytes, rx_bytes);
  summary = rx_bytes[1];
  for (int i = 0; i < 10; i++) status[i] = rx_bytes[2+i];
endtask

task automatic command(input logic [7:0] code);
  frame_of(code, 1);
  jtag_frame(tx_bytes, rx_bytes);
endtask

// RUN over JTAG; returns the core edges from the TCK rise of bit 7 of the
// RUN byte to the first change of the watched pin.
task automatic run_and_measure(input int pin_index, output int unsigned edges);
  pins_t pins_before;
  int unsigned bit7_cycle;
  pins_before = dut_pins();
  fork
    command(CMD_RUN);
    begin
      while (dut_pins() [pin_index] === pins_before[pin_index]) @(negedge clk);
      edges = cycle;
    end
  join
  bit7_cycle = u_drv.seq_rise_cycle[u_drv.shift_index[7]];
  edges = edges - bit7_cycle;
endtask
