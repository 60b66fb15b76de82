// Memory BIST: register block to controller. Configuration and action pulses
// one way (pulses in the APB access cycle, so they act on the edge that ends
// it); run state, results and the end event the other.
interface elver_mbist_cfg_if;
  import elver_mbist_pkg::*;
  logic                    start;
  logic                    refused_clr;
  logic [        MEMS-1:0] cfg_mem;
  logic [         BGS-1:0] cfg_bg;
  logic                    cfg_stop;
  logic [     PAUSE_W-1:0] cfg_pause;

  logic                    busy;
  logic                    done;
  logic                    refused;
  logic                    stopped;
  logic [        MEMS-1:0] fail;
  logic [        MEMS-1:0] run_mem;
  logic [         BGS-1:0] run_bg;
  logic                    run_stop;
  logic                    run_jtag;
  logic [FAIL_COUNT_W-1:0] fail_count;
  logic                    first_valid;
  logic                    first_mem;
  logic [      MEM_AW-1:0] first_addr;
  logic [      ELEM_W-1:0] first_elem;
  logic [        OP_W-1:0] first_op;
  logic [        BG_W-1:0] first_bg;
  logic [       VEC_W-1:0] first_vec;
  logic                    ev_done;  // the end edge of a test follows this cycle

  modport regs(
      output start,
      output refused_clr,
      output cfg_mem,
      output cfg_bg,
      output cfg_stop,
      output cfg_pause,
      input busy,
      input done,
      input refused,
      input stopped,
      input fail,
      input run_mem,
      input run_bg,
      input run_stop,
      input run_jtag,
      input fail_count,
      input first_valid,
      input first_mem,
      input first_addr,
      input first_elem,
      input first_op,
      input first_bg,
      input first_vec,
      input ev_done
  );

  modport ctrl(
      input start,
      input refused_clr,
      input cfg_mem,
      input cfg_bg,
      input cfg_stop,
      input cfg_pause,
      output busy,
      output done,
      output refused,
      output stopped,
      output fail,
      output run_mem,
      output run_bg,
      output run_stop,
      output run_jtag,
      output fail_count,
      output first_valid,
      output first_mem,
      output first_addr,
      output first_elem,
      output first_op,
      output first_bg,
      output first_vec,
      output ev_done
  );
endinterface
