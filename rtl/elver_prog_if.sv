// Program memory access from the host controller to the fetch unit. The host
// controller only writes or reads while the sequencer is not running.
interface elver_prog_if;
  import elver_pkg::*;
  // One-cycle write request, on the edge after WRITE_WORD's byte cycle.
  logic                  wr_en;
  logic [   PROG_AW-1:0] wr_addr;
  logic [PROG_WIDTH-1:0] wr_data;
  // One-cycle read request, on the edge after READ_WORD's address byte
  // cycle; the fetch unit answers with rd_valid within
  // four cycles and then restarts its idle prefetch.
  logic                  rd_req;
  logic [   PROG_AW-1:0] rd_addr;
  logic                  rd_valid;
  logic [PROG_WIDTH-1:0] rd_data;

  modport host(
      output wr_en,
      output wr_addr,
      output wr_data,
      output rd_req,
      output rd_addr,
      input rd_valid,
      input rd_data
  );

  modport mem(
      input wr_en,
      input wr_addr,
      input wr_data,
      input rd_req,
      input rd_addr,
      output rd_valid,
      output rd_data
  );
endinterface
