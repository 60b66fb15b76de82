// Byte-stream command port between a transport front end (SPI slave, later
// JTAG) and the host controller. Event pulses are one cycle wide.
interface elver_cmd_if;
  // Cycle of the detected CS_n fall; the first tx_load of the frame is in
  // the same cycle.
  logic       frame_start;
  // The front end takes tx_byte in this cycle as the next byte to send: at
  // frame start and in the cycle of the eighth detected SCK rise of a byte.
  logic       tx_load;
  // Next byte to send; must be valid in every cycle (combinational from the
  // host controller's registers, never from rx_byte of the same cycle).
  logic [7:0] tx_byte;
  // Byte cycle: one cycle after the eighth detected SCK rise.
  logic       rx_valid;
  logic [7:0] rx_byte;
  // Cycle of the detected CS_n rise, at a byte boundary (frame_end) or
  // mid-byte (frame_error).
  logic       frame_end;
  logic       frame_error;
  // A frame started on another transport was refused by a command-port
  // arbiter (one-cycle pulse; a lone front end ties it low).
  logic       refused;

  modport front(
      output frame_start,
      output tx_load,
      input tx_byte,
      output rx_valid,
      output rx_byte,
      output frame_end,
      output frame_error,
      output refused
  );

  modport host(
      input frame_start,
      input tx_load,
      output tx_byte,
      input rx_valid,
      input rx_byte,
      input frame_end,
      input frame_error,
      input refused
  );
endinterface
