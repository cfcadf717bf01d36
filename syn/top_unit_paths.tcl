# ROUTED TOP
set results $::env(RESULTS)

foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $results/6_final.v
link_design $::env(UNIT)
read_spef $results/6_final.spef
read_sdc $results/6_final.sdc

# REGISTERS BY UNIT
# The units are flattened into the top, so a register's unit is the first part
# of its name.
set registers {}
foreach cell [all_registers -cells] {
  if {[regexp {^(u_[a-z]+)[\\]?/} [get_full_name $cell] -> unit]} {
    dict lappend registers $unit $cell
  }
}

set channel [open $::env(OUT) w]
foreach unit [lsort [dict keys $registers]] {
  puts $channel "registers $unit [llength [dict get $registers $unit]]"
}

# PATHS
foreach from [lsort [dict keys $registers]] {
  foreach to [lsort [dict keys $registers]] {
    if {$from eq $to} {
      continue
    }
    foreach delay {max min} {
      set ends [find_timing_paths -from [dict get $registers $from] -to [dict get $registers $to] \
        -path_delay $delay]
      if {[llength $ends] == 0} {
        puts $channel "path $from $to $delay none"
        continue
      }
      set path_end [lindex $ends 0]
      puts $channel [format "path %s %s %s %.2f %s %s" $from $to $delay [get_property $path_end slack] \
        [get_full_name [get_property $path_end startpoint]] [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
puts $channel "end"
close $channel
