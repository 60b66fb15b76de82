// Exec to DAC serializer. start is made in the cycle before DACW's issue
// edge; SYNC falls on that edge.
interface elver_dac_if;
  import elver_pkg::*;
  logic                     start;
  logic [DAC_FRAME_MAX-1:0] data;
  // Return to idle on the next edge: SYNC high, SCK low, SDO low.
  logic                     safe;
  // A frame is in progress (SYNC low); for checkers.
  logic                     busy;

  modport ctrl(output start, output data, output safe, input busy);

  modport ser(input start, input data, input safe, output busy);
endinterface
