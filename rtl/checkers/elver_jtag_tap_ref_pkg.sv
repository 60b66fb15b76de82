// TAP state codes and successor rule of the JTAG page (section "TAP
// controller"), written from the page for the JTAG benches and checker; the
// RTL has its own in elver_jtag_pkg.
package elver_jtag_tap_ref_pkg;

  localparam logic [3:0] ST_EXIT2_DR = 4'h0;
  localparam logic [3:0] ST_EXIT1_DR = 4'h1;
  localparam logic [3:0] ST_SHIFT_DR = 4'h2;
  localparam logic [3:0] ST_PAUSE_DR = 4'h3;
  localparam logic [3:0] ST_SELECT_IR = 4'h4;
  localparam logic [3:0] ST_UPDATE_DR = 4'h5;
  localparam logic [3:0] ST_CAPTURE_DR = 4'h6;
  localparam logic [3:0] ST_SELECT_DR = 4'h7;
  localparam logic [3:0] ST_EXIT2_IR = 4'h8;
  localparam logic [3:0] ST_EXIT1_IR = 4'h9;
  localparam logic [3:0] ST_SHIFT_IR = 4'hA;
  localparam logic [3:0] ST_PAUSE_IR = 4'hB;
  localparam logic [3:0] ST_RUN_IDLE = 4'hC;
  localparam logic [3:0] ST_UPDATE_IR = 4'hD;
  localparam logic [3:0] ST_CAPTURE_IR = 4'hE;
  localparam logic [3:0] ST_RESET = 4'hF;

  function automatic logic [3:0] tap_successor(input logic [3:0] cur, input logic tms_bit);
    case (cur)
      ST_RESET:      return tms_bit ? ST_RESET : ST_RUN_IDLE;
      ST_RUN_IDLE:   return tms_bit ? ST_SELECT_DR : ST_RUN_IDLE;
      ST_SELECT_DR:  return tms_bit ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: return tms_bit ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   return tms_bit ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   return tms_bit ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   return tms_bit ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   return tms_bit ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  return tms_bit ? ST_SELECT_DR : ST_RUN_IDLE;
      ST_SELECT_IR:  return tms_bit ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: return tms_bit ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   return tms_bit ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   return tms_bit ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   return tms_bit ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   return tms_bit ? ST_UPDATE_IR : ST_SHIFT_IR;
      default:       return tms_bit ? ST_SELECT_DR : ST_RUN_IDLE;  // Update-IR
    endcase
  endfunction

endpackage
