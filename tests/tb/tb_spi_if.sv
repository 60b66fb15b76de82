// SPI host pins of the benches, with the core clock, a cycle count and the
// notes the host leaves for its bench (frame starts, command byte rises).
interface tb_spi_if (
    input logic clk
);
  logic              sck = 1'b0;
  logic              cs_n = 1'b1;
  logic              mosi = 1'b0;
  logic              miso;
  // The design's running_o, for the host's waits.
  logic              running;
  // Rising clock edges since time 0, for frames aligned to a core cycle.
  int unsigned       cycle = 0;
  // Bumped at the SCK rise of bit 0 of byte 0 (the command byte's last bit),
  // with that byte: the reference instant of the RUN and ABORT latencies.
  int unsigned       cmd_rise_count = 0;
  logic        [7:0] cmd_byte = 8'h00;
  // Bumped at the start of every frame (tb_spi_host.frame_note has its line
  // for the bench's log).
  int unsigned       frame_count = 0;

  always @(posedge clk) cycle = cycle + 1;
endinterface
