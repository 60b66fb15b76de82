// Ring level: the records between the hardware write index and the software
// read index, each index with its wrap bit (drain engine specification,
// section 5, Ring indices).
module elver_drain_ring_level
  import elver_drain_pkg::*;
(
    input  logic             wr_wrap_i,
    input  logic [IDX_W-1:0] wr_idx_i,
    input  logic             rd_wrap_i,
    input  logic [IDX_W-1:0] rd_idx_i,
    input  logic [IDX_W-1:0] cap_i,
    output logic [LVL_W-1:0] level_o
);

  // Equal wrap bits: both indices are in the same lap of the ring; otherwise
  // the write index has passed the end of the ring once more. With both
  // indices below the capacity and the read position not ahead of the write
  // position, the level lies in 0 .. cap.
  assign level_o = (wr_wrap_i == rd_wrap_i) ? {1'b0, wr_idx_i} - {1'b0, rd_idx_i} :
                                              {1'b0, wr_idx_i} + {1'b0, cap_i} - {1'b0, rd_idx_i};

endmodule
