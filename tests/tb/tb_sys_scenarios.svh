// The scenario groups of tb_sys. A group is one file of scenario tasks and
// one dispatch task run_GROUP(name, listing, found): with listing it prints
// a "SCENARIO name" line per scenario; otherwise it runs the named one and
// sets found, or leaves found clear. Add a group with its include and its
// call below.
`include "tb_sys_drain.svh"
`include "tb_sys_jtag.svh"
`include "tb_sys_xabort.svh"

task automatic run_scenario(input string name, input bit listing, output bit found);
  found = 1'b0;
  run_drain(name, listing, found);
  run_jtag(name, listing, found);
  run_xabort(name, listing, found);
endtask
