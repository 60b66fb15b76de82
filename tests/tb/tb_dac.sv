// Behavioral serial DAC: deserializes SYNC-framed words on SCK falling edges
// (SPI mode 1) and counts frames that end short or long.
module tb_dac #(
    parameter int unsigned FRAME_LEN = 16,
    parameter int unsigned MAX_WORDS = 4096
) (
    input logic clear_i,
    input logic sdo_i,
    input logic sck_i,
    input logic sync_ni
);

  logic [FRAME_LEN-1:0] words[MAX_WORDS];
  int unsigned word_count;
  int unsigned bad_frames;
  int unsigned last_bad_bits;
  // Optional output file: one hex word per line as frames complete.
  int out_fd = 0;

  logic [FRAME_LEN-1:0] shift_reg;
  int unsigned bit_count;
  logic in_frame;

  always @(posedge clear_i) begin
    word_count = 0;
    bad_frames = 0;
    last_bad_bits = 0;
    bit_count = 0;
    in_frame = 1'b0;
  end

  always @(negedge sync_ni) begin
    if (!clear_i) begin
      in_frame  = 1'b1;
      bit_count = 0;
      shift_reg = '0;
    end
  end

  always @(negedge sck_i) begin
    if (!clear_i && in_frame && !sync_ni) begin
      shift_reg = {shift_reg[FRAME_LEN-2:0], sdo_i};
      bit_count++;
    end
  end

  always @(posedge sync_ni) begin
    if (!clear_i && in_frame) begin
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
    end
  end

endmodule
