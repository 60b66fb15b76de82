// SYNC-framed DAC serializer: DAC_FRAME_LEN bits MSB first, SCK = clk /
// DAC_DIV idle low, SDO changing on SCK rising edges, abort to idle.
module elver_dac_ser
  import elver_pkg::*;
#(
    parameter int unsigned DAC_FRAME_LEN_P = DAC_FRAME_LEN,
    parameter int unsigned DAC_DIV_P = DAC_DIV
) (
    input  logic            clk_i,
    input  logic            rst_ni,
           elver_dac_if.ser dac,
    output logic            dac_sdo_o,
    output logic            dac_sck_o,
    output logic            dac_sync_no
);

  // A frame is 2L+1 phases of H cycles each: phase 0 holds SCK low after the
  // SYNC fall, odd phases hold SCK high, even phases SCK low, and the end of
  // phase 2L raises SYNC.
  localparam int unsigned HALF_DIV = DAC_DIV_P / 2;
  localparam int unsigned DIV_CNT_W = (HALF_DIV > 1) ? $clog2(HALF_DIV) : 1;
  localparam int unsigned PHASE_W = $clog2(2 * DAC_FRAME_LEN_P + 2);
  localparam logic [DIV_CNT_W-1:0] DIV_LAST = DIV_CNT_W'(HALF_DIV - 1);
  localparam logic [PHASE_W-1:0] PHASE_END = PHASE_W'(2 * DAC_FRAME_LEN_P + 1);

  logic                       active_q;
  logic [      DIV_CNT_W-1:0] div_count_q;
  logic [        PHASE_W-1:0] phase_q;
  logic [DAC_FRAME_LEN_P-1:0] shift_q;
  logic                       sdo_q;
  logic                       sck_q;
  logic                       sync_nq;
  logic [        PHASE_W-1:0] next_phase;

  assign next_phase = phase_q + 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      div_count_q <= '0;
      phase_q     <= '0;
      shift_q     <= '0;
      sdo_q       <= 1'b0;
      sck_q       <= 1'b0;
      sync_nq     <= 1'b1;
    end else if (dac.safe) begin
      active_q    <= 1'b0;
      div_count_q <= '0;
      phase_q     <= '0;
      sdo_q       <= 1'b0;
      sck_q       <= 1'b0;
      sync_nq     <= 1'b1;
    end else if (dac.start) begin
      active_q    <= 1'b1;
      div_count_q <= '0;
      phase_q     <= '0;
      shift_q     <= dac.data[DAC_FRAME_LEN_P-1:0];
      sdo_q       <= dac.data[DAC_FRAME_LEN_P-1];
      sck_q       <= 1'b0;
      sync_nq     <= 1'b0;
    end else if (active_q) begin
      if (div_count_q != DIV_LAST) begin
        div_count_q <= div_count_q + 1'b1;
      end else begin
        div_count_q <= '0;
        phase_q     <= next_phase;
        if (next_phase == PHASE_END) begin
          active_q <= 1'b0;
          sdo_q    <= 1'b0;
          sync_nq  <= 1'b1;
        end else if (next_phase[0]) begin
          // SCK rise: present the bit at the top of the shifter (bit 0 is
          // already on SDO since the SYNC fall).
          sck_q <= 1'b1;
          sdo_q <= shift_q[DAC_FRAME_LEN_P-1];
        end else begin
          // SCK fall: the DAC samples SDO here; move on to the next bit.
          sck_q   <= 1'b0;
          shift_q <= shift_q << 1;
        end
      end
    end
  end

  assign dac.busy    = ~sync_nq;
  assign dac_sdo_o   = sdo_q;
  assign dac_sck_o   = sck_q;
  assign dac_sync_no = sync_nq;

endmodule
