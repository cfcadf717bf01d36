lassign $argv top source_list out_dir sdc_file threads effort
set units [lrange $argv 6 end]

set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set lef_dir $platform/lef

# LIBRARIES
# The first library sets the time unit (ps), so the macros, which are in ns,
# come last. The register files have one corner only.
foreach group {
  SIMPLE_RVT_SS_nldm_211120.lib.gz
  INVBUF_RVT_SS_nldm_220122.lib.gz
  AO_RVT_SS_nldm_211120.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib
} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
set macros {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $lef_dir/$macro.lef
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Buffers on wide nets to register and macro data pins are built here, not
# left to layout
set_layout_estimate -figures {hand_over 0 pin_trees 4}

# Each unit is built once as a module of its own, with the times at its ports
# taken from the whole design
if {[llength $units] > 0} {
  set_keep_hierarchy -ports {*}$units
}
set_thread_count $threads

# SOURCES
set files {}
set options [list -top $top]
set channel [open $source_list r]
foreach word [split [read $channel] "\n"] {
  set word [string trim $word]
  if {$word eq ""} {
    continue
  } elseif {[regexp {^\+define\+(.+)$} $word -> value]} {
    foreach define [split $value +] { lappend options -define $define }
  } elseif {[regexp {^\+incdir\+(.+)$} $word -> value]} {
    foreach folder [split $value +] { lappend options -include $folder }
  } else {
    lappend files $word
  }
}
close $channel
read_rtl {*}$options $files
read_sdc $sdc_file

# BUILD
# SYNTH_STAGES names a folder for the inner stages that guide eqcheck. They
# leave the netlist as it is.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stage_options [list -stages $::env(SYNTH_STAGES)]
}
synthesize -effort $effort {*}$stage_options

# REPORTS
report_results > $out_dir/results.txt
report_results
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_check_types -violators > $out_dir/design_rules.txt

# Worst path into each unit of the top
set instances {}
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  regexp {^(u_[^./]+)} $name -> instance
  if {[info exists instance]} {
    dict set instances $instance 1
    unset instance
  }
}
set report $out_dir/units.txt
file delete $report
foreach unit [lsort [dict keys $instances]] {
  set channel [open $report a]
  puts $channel "Unit $unit"
  close $channel
  report_checks -to $unit* -path_count 1 >> $report
  report_checks -to $unit* -path_count 10 -format end >> $report
}

write_netlist $out_dir/$top.v
