// Time-sync internal port: configuration and actions from the registers,
// the detected pulse from the filter, state, events and drift from control.
interface elver_tsync_cfg_if;
  import elver_tsync_pkg::*;
  // Registers to filter.
  logic                     edge_sel;
  logic      [FILTER_W-1:0] filter_len;
  // Filter to control and registers: a pulse passed the filter in this
  // cycle; the synchronized pin level.
  logic                     det;
  logic                     level;
  // Registers to control. arm and stop are one-cycle actions in the access
  // phase of a CMD write.
  logic                     mode;
  logic      [PERIOD_W-1:0] period;
  logic      [   TOL_W-1:0] tolerance;
  logic      [  WORD_W-1:0] preset;
  logic                     preset_pend;
  logic                     arm;
  logic                     stop;
  // Control to registers: events of this cycle (set their flags and counts
  // on the next edge), the drift of an accepted pulse, and state.
  ts_state_e                state;
  logic                     accept;
  logic                     reject;
  logic                     miss;
  logic                     desync_ev;
  logic                     load_lost;
  logic      [  WORD_W-1:0] drift;
  logic                     desync;
  logic      [DESYNC_W-1:0] desync_cnt;

  modport regs(
      output edge_sel,
      output filter_len,
      input level,
      output mode,
      output period,
      output tolerance,
      output preset,
      output preset_pend,
      output arm,
      output stop,
      input state,
      input accept,
      input reject,
      input miss,
      input desync_ev,
      input load_lost,
      input drift,
      input desync,
      input desync_cnt
  );

  modport filter(input edge_sel, input filter_len, output det, output level);

  modport ctrl(
      input det,
      input mode,
      input period,
      input tolerance,
      input preset,
      input preset_pend,
      input arm,
      input stop,
      output state,
      output accept,
      output reject,
      output miss,
      output desync_ev,
      output load_lost,
      output drift,
      output desync,
      output desync_cnt
  );
endinterface
