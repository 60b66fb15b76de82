// Cross-transport ABORT scenarios of tb_sys (system page, section 3): a
// refused frame whose first complete byte is ABORT stops a running program
// through the core's external stop request (state STOPPED, sequencer
// specification, section 17); COLLISION is set and the refused frame reads
// 0xFF. An ABORT later in a refused frame stops nothing.

// SEL CH2; LOOP 2000: SAMPLE, WAIT 100; HALT: records to stream, and a
// run long enough for any frame to cut it.
localparam logic [23:0] XABORT_PROGRAM[5] = '{
    24'h400002,
    24'hC307D0,
    24'h500000,
    24'h100064,
    24'hA00000
};

task automatic xabort_program();
  logic [23:0] words[$];
  foreach (XABORT_PROGRAM[i]) words.push_back(XABORT_PROGRAM[i]);
  words.push_back(24'h900000);
  spi.load_program(words);
endtask

// One frame on the other transport while this one owns the port: other
// is 1 for JTAG inside SPI, 0 for SPI inside JTAG.
task automatic xabort_inside(input bit jtag_inside, input logic [7:0] inner[$],
                             output logic [7:0] inner_rx[$]);
  logic [7:0] outer[$];
  logic [7:0] outer_rx[$];
  outer.push_back(CMD_STREAM);
  repeat (1 + 5 * 30) outer.push_back(8'h00);
  fork
    begin
      if (jtag_inside) spi_frame(outer, 0, 0, outer_rx);
      else jtag_frame(outer, outer_rx);
    end
    begin
      wait_cycles(300 + $urandom_range(1500));
      if (jtag_inside) begin
        if (owner_q != OWNER_SPI) fail("the SPI frame does not own the port");
        jtag_frame(inner, inner_rx);
      end else begin
        if (owner_q != OWNER_JTAG) fail("the JTAG frame does not own the port");
        spi_frame(inner, 0, 0, inner_rx);
      end
    end
  join
  foreach (inner_rx[n]) if (inner_rx[n] !== REFUSAL) fail("the refused frame did not read 0xFF");
endtask

task automatic scn_xabort(input bit jtag_inside);
  logic [7:0] inner[$];
  logic [7:0] inner_rx[$];
  int unsigned stops_before;
  jtag_ir(INSTR_CMD);
  xabort_program();
  spi.command(CMD_CLEAR_FLAGS);
  // ABORT as the refused frame's second byte: payload, no stop.
  spi.command(CMD_RUN);
  inner = '{CMD_NOP, CMD_ABORT};
  stops_before = xaborts;
  xabort_inside(jtag_inside, inner, inner_rx);
  if (xaborts != stops_before) fail("the bench predicted a stop for an ABORT in byte 1");
  if (!running) fail("an ABORT in byte 1 of a refused frame stopped the program");
  // ABORT as the refused frame's command byte: STOPPED on the edge after
  // its byte cycle (compared with the model on every cycle).
  inner = '{CMD_ABORT};
  xabort_inside(jtag_inside, inner, inner_rx);
  if (xaborts != stops_before + 1) fail("the refused ABORT byte was not predicted as a stop");
  if (running) fail("the cross-transport ABORT did not stop the program");
  read_status();
  if (status[0] !== 8'(STATE_STOPPED)) fail($sformatf("state %0d, STOPPED expected", status[0]));
  if (summary[7:5] !== 3'(STATE_STOPPED)) fail("summary state not STOPPED");
  if (!status[3][FLAG_COLLISION]) fail("COLLISION not set by the refused frame");
  if (status[1] !== 8'd0) fail("error code recorded by a stop");
  // A refused ABORT while not running changes nothing.
  spi.command(CMD_CLEAR_FLAGS);
  xabort_inside(jtag_inside, inner, inner_rx);
  read_status();
  if (status[0] !== 8'(STATE_STOPPED)) fail("a refused ABORT while stopped changed the state");
  // RUN from STOPPED starts again at 0.
  spi.command(CMD_RUN);
  wait_cycles(8);
  if (!running) fail("RUN after STOPPED did not start");
  spi.command(CMD_ABORT);
  read_status();
  if (status[0] !== 8'(STATE_ABORTED)) fail("ABORT on the owning transport: not ABORTED");
endtask

task automatic run_xabort(input string name, input bit listing, inout bit found);
  if (listing) begin
    $display("SCENARIO xabort_jtag_in_spi");
    $display("SCENARIO xabort_spi_in_jtag");
    return;
  end
  if (found) return;
  found = 1'b1;
  case (name)
    "xabort_jtag_in_spi": scn_xabort(1'b1);
    "xabort_spi_in_jtag": scn_xabort(1'b0);
    default: found = 1'b0;
  endcase
endtask
