# Layout summary of elver-seq, run by the stock flow's `run` target.
# ELVER_REPORT_STAGE=floorplan (make synth): cells, area and worst paths after
# floorplan. ELVER_REPORT_STAGE=final (make pnr): the routed design's figures
# and the pass criteria of make pnr; a missing input or an unmet criterion
# ends the script with an error.
source $::env(SCRIPTS_DIR)/load.tcl

set elver_period 20.345
set elver_problems {}

proc elver_input {name} {
  set path $::env(RESULTS_DIR)/$name
  if { ![file exists $path] } {
    puts "elver report error: $path is missing"
    exit 1
  }
  return $name
}

proc elver_ns {seconds} {
  return [format "%.3f" [expr { $seconds * 1e9 }]]
}

# Cells without fill and decap (CORE SPACER), their area, and that area over
# the core area.
proc elver_cells {} {
  set block [ord::get_db_block]
  set counts [dict create]
  set area 0.0
  set spacers 0
  set dbu [$block getDbUnitsPerMicron]
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if { [$master getType] eq "CORE_SPACER" } {
      incr spacers
      continue
    }
    dict incr counts [$master getType]
    set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  }
  set core [$block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
  set total 0
  dict for {type count} $counts {
    puts "cells $type: $count"
    incr total $count
  }
  puts "cells: $total (fill and decap cells besides: $spacers)"
  # Flops: the edge-triggered registers but the SRAM macros (BLOCK);
  # antenna cells: the diodes of the flow's antenna repair.
  set flops 0
  foreach reg [all_registers -edge_triggered -cells] {
    if { [[[sta::sta_to_db_inst $reg] getMaster] getType] ne "BLOCK" } {
      incr flops
    }
  }
  set antennas 0
  foreach inst [$block getInsts] {
    if { [string match -nocase "*antenna*" [[$inst getMaster] getName]] } {
      incr antennas
    }
  }
  puts "flops: $flops, antenna cells: $antennas"
  puts [format "cell area: %.0f um2 (macros included)" $area]
  puts [format "utilization: %.1f%% of a %.0f um2 core" [expr { 100.0 * $area / $core_area }] \
    $core_area]
}

if { $::env(ELVER_REPORT_STAGE) eq "floorplan" } {
  load_design [elver_input 2_floorplan.odb] [elver_input 2_floorplan.sdc]
  puts "=== elver report: after synthesis and floorplan"
  elver_cells
  puts "--- setup, slow corner (resets are not buffered before placement)"
  report_worst_slack -max -digits 3
  report_checks -path_delay max -scenes slow -group_path_count 5 -format end -digits 3
  report_checks -path_delay max -scenes slow -digits 3
  puts "--- setup, slow corner, flop to flop"
  set flops [all_registers -edge_triggered -clock_pins]
  report_checks -path_delay max -scenes slow -from $flops -group_path_count 5 -format end -digits 3
  report_checks -path_delay max -scenes slow -from $flops -digits 3
  puts "--- hold, fast corner"
  report_checks -path_delay min -scenes fast -digits 3
  puts "=== elver report end"
  exit 0
}
if { $::env(ELVER_REPORT_STAGE) ne "final" } {
  puts "elver report error: ELVER_REPORT_STAGE is neither floorplan nor final"
  exit 1
}

load_design [elver_input 6_final.odb] [elver_input 6_final.sdc]
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/[elver_input 6_final.spef]

puts "=== elver report: routed design"
elver_cells

# Constraints: the clock of the specification and a delay on every port.
set period [get_property [get_clocks core_clock] period]
puts "clock period: $period ns"
if { abs($period - $elver_period) > 0.001 } {
  lappend elver_problems "clock period $period ns, not $elver_period ns"
}
# Each port needs a setup (maximum delay) and a hold (minimum delay) path of
# its own: a port with a maximum delay alone would escape hold analysis.
set unconstrained {}
foreach port [all_inputs] {
  if { [get_name $port] eq "clk_i" } {
    continue
  }
  foreach min_max {max min} {
    if { [llength [find_timing_paths -path_delay $min_max -from $port]] == 0 } {
      lappend unconstrained "[get_name $port]($min_max)"
    }
  }
}
foreach port [all_outputs] {
  foreach min_max {max min} {
    if { [llength [find_timing_paths -path_delay $min_max -to $port]] == 0 } {
      lappend unconstrained "[get_name $port]($min_max)"
    }
  }
}
puts "ports without a timed setup and hold path: [llength $unconstrained] $unconstrained"
if { [llength $unconstrained] } {
  lappend elver_problems "ports without a maximum or minimum input or output delay: $unconstrained"
}

# Setup and hold per corner, with the extracted parasitics of the flow.
foreach scene {slow fast} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $scene] $min_max]
    puts "$check WNS, $scene corner: [elver_ns $slack] ns"
    if { $slack < 0 } {
      lappend elver_problems "$check slack [elver_ns $slack] ns at the $scene corner"
    }
  }
}

# Hold at the ports: the worst hold slack of the paths from every input but
# the clock and rst_ni, from rst_ni alone (its reset gate in front of every
# flop, which would otherwise hide the other inputs) and to every output, per
# corner, with the minimum port delays of the SDC. A port group without a
# timed hold path cannot be reported and fails.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
foreach scene {slow fast} {
  foreach {label from_to ports} [list "inputs but rst_ni" -from $data_inputs "rst_ni" -from \
      [get_ports rst_ni] "outputs" -to [all_outputs]] {
    set paths [find_timing_paths -path_delay min -scenes $scene $from_to $ports -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts "elver report error: no hold path $from_to $label at the $scene corner"
      exit 1
    }
    set slack [[lindex $paths 0] slack]
    puts "port hold WNS, $label, $scene corner: [elver_ns $slack] ns"
    if { $slack < 0 } {
      lappend elver_problems "hold slack [elver_ns $slack] ns $from_to $label at the $scene corner"
    }
  }
}
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match "hold*" [$inst getName]] } {
    incr hold_buffers
  }
}
puts "hold buffers (instances named hold* by the flow's hold repair): $hold_buffers"

# The no-bubble fetch: program RAM read data through predecode to its own
# read address, in the blocks that hold the sequencer core (ELVER_FETCH_PATH
# from the block's flow settings; a block without the core has no such path).
if { ![info exists ::env(ELVER_FETCH_PATH)] } {
  puts "elver report error: ELVER_FETCH_PATH is not set by the block's flow settings"
  exit 1
}
if { $::env(ELVER_FETCH_PATH) } {
  set prog_ram [get_cells -hierarchical -filter "ref_name == RM_IHPSG13_2P_64x32_c2" *]
  if { [llength $prog_ram] != 1 } {
    puts "elver report error: no program memory macro"
    exit 1
  }
  set fetch [find_timing_paths -path_delay max -scenes slow \
    -through [get_pins -of_objects $prog_ram -filter "name =~ B_DOUT*"] \
    -to [get_pins -of_objects $prog_ram -filter "name =~ B_ADDR*"]]
  if { [llength $fetch] != 1 } {
    puts "elver report error: no path from the program RAM's data to its read address"
    exit 1
  }
  set fetch [lindex $fetch 0]
  puts "fetch path, program RAM B_DOUT to B_ADDR, slow corner: arrival\
    [elver_ns [$fetch data_arrival_time]] ns, required [elver_ns [$fetch data_required_time]] ns,\
    slack [elver_ns [$fetch slack]] ns"
} else {
  puts "fetch path: none, the block holds no sequencer core"
}

# Routing: signal nets with two or more terminals and no wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terms >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
if { $unrouted } {
  lappend elver_problems "$unrouted unrouted nets"
}

# Router DRC: the detailed router's final report (one "violation type" entry
# per violation, empty when clean) must agree with the last count in its log.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set route_log $::env(LOG_DIR)/5_2_route.log
foreach path [list $drc_report $route_log] {
  if { ![file exists $path] } {
    puts "elver report error: $path is missing"
    exit 1
  }
}
set drc 0
set file [open $drc_report r]
foreach line [split [read $file] "\n"] {
  if { [string match "violation type:*" $line] } {
    incr drc
  } elseif { [string trim $line] ne "" && ![regexp {^\s+(srcs|bbox|comment)} $line] } {
    puts "elver report error: $drc_report: cannot read \"$line\""
    exit 1
  }
}
close $file
set logged ""
set file [open $route_log r]
foreach line [split [read $file] "\n"] {
  regexp {Number of violations = ([0-9]+)} $line -> logged
}
close $file
if { $logged eq "" || $logged != $drc } {
  puts "elver report error: router log count \"$logged\" differs from $drc_report ($drc)"
  exit 1
}
puts "router DRC violations: $drc"
if { $drc != 0 } {
  lappend elver_problems "$drc DRC violations after detailed routing"
}

puts "--- worst setup path, slow corner"
report_checks -path_delay max -scenes slow -digits 3
puts "--- worst hold path, fast corner"
report_checks -path_delay min -scenes fast -digits 3
puts "--- worst hold path from rst_ni, fast corner"
report_checks -path_delay min -scenes fast -from [get_ports rst_ni] -digits 3

if { [llength $elver_problems] } {
  foreach problem $elver_problems {
    puts "FAIL: $problem"
  }
  puts "=== elver report end: FAIL"
  exit 1
}
puts "=== elver report end: PASS"
