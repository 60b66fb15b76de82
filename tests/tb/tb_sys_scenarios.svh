// The scenario groups of tb_sys. A group is one file of scenario tasks and
// one dispatch task run_GROUP(name, listing, found): with listing it prints
// a "SCENARIO name" line per scenario; otherwise it runs the named one and
// sets found, or leaves found clear. Add a group with its include and its
// call below.
`include "tb_sys_drain.svh"
`include "tb_sys_jtag.svh"
`include "tb_sys_xabort.svh"
`include "tb_sys_hooks.svh"
`include "tb_sys_companion.svh"
`include "tb_sys_hkmon.svh"
`include "tb_sys_tsync.svh"
`include "tb_sys_mbist.svh"
`include "tb_sys_mbist_flush.svh"

task automatic run_scenario(input string name, input bit listing, output bit found);
  found = 1'b0;
  run_drain(name, listing, found);
  run_jtag(name, listing, found);
  run_xabort(name, listing, found);
  run_hooks(name, listing, found);
  run_hkmon(name, listing, found);
  run_tsync(name, listing, found);
  run_mbist(name, listing, found);
  run_mbist_flush(name, listing, found);
endtask
