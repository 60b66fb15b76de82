// Behavioral serial DAC: deserializes SYNC-framed words on SCK falling edges
// (SPI mode 1) and counts frames that end short or long.
module tb_dac #(
    parameter int unsigned FRAME_LEN = 16,
    parameter int unsigned MAX_WORDS = 4096
) (
    input logic clk_i,
    input logic clear_i,
    input logic sdo_i,
    input logic sck_i,
    input logic sync_ni
);

  logic [FRAME_LEN-1:0] words[MAX_WORDS];
  int unsigned word_count = 0;
  int unsigned bad_frames = 0;
  int unsigned last_bad_bits = 0;
  // Optional output file: one hex word per line as frames complete.
  int out_fd = 0;

  logic [FRAME_LEN-1:0] shift_reg = '0;
  int unsigned bit_count = 0;
  logic in_frame = 1'b0;
  logic prev_sck = 1'b0;
  logic prev_sync_n = 1'b1;

  // Every pin watched here changes only on a rising clock edge (flop outputs,
  // or the model's prediction for that edge), so one sample in the middle of
  // each cycle sees every pin edge, and a SYNC rise on the same clock edge as
  // an SCK fall is seen as one event instead of two in scheduler order. Such
  // a frame is short on every pin set: SYNC no longer holds the frame when
  // SCK falls, so the DAC takes no bit. The specification leaves a stop on
  // the edge of the last fall undefined; what matters is one rule for the
  // design's and the model's pins.
  always @(negedge clk_i) begin
    if (clear_i) begin
      word_count = 0;
      bad_frames = 0;
      last_bad_bits = 0;
      bit_count = 0;
      in_frame = 1'b0;
    end else if (in_frame && sync_ni) begin
      in_frame = 1'b0;
      if (bit_count == FRAME_LEN) begin
        if (word_count < MAX_WORDS) words[word_count] = shift_reg;
        word_count++;
        if (out_fd != 0) $fdisplay(out_fd, "%h", shift_reg);
      end else begin
        // A real DAC ignores a frame that is not exactly FRAME_LEN bits.
        bad_frames++;
        last_bad_bits = bit_count;
      end
    end else if (in_frame && prev_sck && !sck_i) begin
      shift_reg = {shift_reg[FRAME_LEN-2:0], sdo_i};
      bit_count++;
    end else if (!in_frame && prev_sync_n && !sync_ni) begin
      // An SCK fall on the SYNC fall edge comes before the frame: no bit.
      in_frame  = 1'b1;
      bit_count = 0;
      shift_reg = '0;
    end
    prev_sck = sck_i;
    prev_sync_n = sync_ni;
  end

endmodule
