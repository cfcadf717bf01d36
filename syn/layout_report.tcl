set report_file $::env(REPORTS_DIR)/6_layout.rpt
set channel [open $report_file w]

# SLACK AT EACH CORNER
foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# CELLS AND AREA
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
}
puts $channel "cells $cells"
puts $channel "macros $macros"
set core [[ord::get_db_block] getCoreArea]
set design_area 0.0
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  set design_area [expr {$design_area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $channel [format "area %.1f" $design_area]
puts $channel [format "core_area %.1f" [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]]

# ROUTED NETS
# A net with two or more pins needs wires. Power nets are routed by the grid.
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "nets $nets"
puts $channel "unrouted_nets $unrouted"

# FAILING PATHS
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $channel "paths $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -slack_max 0 \
      -group_path_count 20 -endpoint_path_count 1 -format summary >> $report_file
    set channel [open $report_file a]
  }
}
puts $channel "end"
close $channel
