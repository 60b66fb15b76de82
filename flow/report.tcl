# Summary of the floorplanned netlist: cell count, area, worst setup paths at
# the slow corner (from inputs and between flops) and worst hold path (fast).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 2_floorplan.odb 2_floorplan.sdc

puts "=== elver report: after synthesis and floorplan"
set counts [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  dict incr counts [[$inst getMaster] getType]
}
dict for {type count} $counts {
  puts "cells $type: $count"
}
report_design_area
report_cell_usage
puts "--- setup, slow corner (resets are not buffered before placement)"
report_worst_slack -max -digits 3
report_tns -max -digits 3
report_checks -path_delay max -scenes slow -group_path_count 5 -format end -digits 3
report_checks -path_delay max -scenes slow -digits 3
puts "--- setup, slow corner, flop to flop"
set flops [all_registers -edge_triggered -clock_pins]
report_checks -path_delay max -scenes slow -from $flops -group_path_count 5 -format end -digits 3
report_checks -path_delay max -scenes slow -from $flops -digits 3
puts "--- hold, fast corner"
report_worst_slack -min -digits 3
report_checks -path_delay min -scenes fast -digits 3
puts "=== elver report end"
