# ROUTED UNIT
set unit $::env(UNIT)
set results $::env(RESULTS)

foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $results/6_final.v
link_design $unit
read_spef $results/6_final.spef
read_sdc $results/6_final.sdc

# PORT DELAYS
# Every port is timed from the ideal clock edge at clk, with no external delay
# and no uncertainty, so that the figures of two units can be added. A delay
# given again without -add_delay takes the place of the budget and its
# reference pin, where unset_input_delay stops sta.
set clock [get_clocks clk]
set period [get_property $clock period]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay 0 -clock $clock $data_inputs
set_output_delay 0 -clock $clock [all_outputs]
set_clock_uncertainty 0 $clock

set channel [open $::env(OUT) w]
puts $channel "period $period"

# CLOCK INSERTION DELAY
set latencies {}
foreach pin [all_registers -clock_pins] {
  lappend latencies [get_property $pin arrival_max_rise]
}
set latencies [lsort -real $latencies]
set count [llength $latencies]
puts $channel [format "latency min %.2f median %.2f max %.2f" [lindex $latencies 0] \
  [lindex $latencies [expr {$count / 2}]] [lindex $latencies end]]

# PATHS THROUGH THE UNIT
set input_names {}
foreach port $data_inputs {
  dict set input_names [get_full_name $port] 1
}
# A path end lasts only until the next search, so the outputs are named first.
set through_outputs {}
foreach path_end [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
    -group_path_count 100000 -endpoint_path_count 1] {
  lappend through_outputs [get_full_name [get_property $path_end endpoint]]
}
foreach output $through_outputs {
  set starts {}
  foreach start [get_fanin -to [get_ports $output] -startpoints_only -flat] {
    lappend starts [get_full_name $start]
  }
  foreach name $starts {
    if {![dict exists $input_names $name]} {
      continue
    }
    set late [find_timing_paths -from [get_ports $name] -to [get_ports $output] -path_delay max]
    if {[llength $late] == 0} {
      continue
    }
    set delay_max [expr {$period - [get_property [lindex $late 0] slack]}]
    set early [find_timing_paths -from [get_ports $name] -to [get_ports $output] -path_delay min]
    set delay_min [get_property [lindex $early 0] slack]
    puts $channel [format "through %s %s max %.2f min %.2f" $name $output $delay_max $delay_min]
  }
}

# PATHS TO AND FROM THE REGISTERS
# With the paths through the unit set aside, the slack of an output is that of
# its latest and earliest launch, and the slack of an input that of its
# capture, for each edge at the port.
set_false_path -from $data_inputs -to [all_outputs]
foreach port [concat $data_inputs [all_outputs]] {
  set line "port [get_full_name $port] [get_property $port direction]"
  foreach property {slack_max_rise slack_max_fall slack_min_rise slack_min_fall} {
    append line " [get_property $port $property]"
  }
  puts $channel $line
}
puts $channel "end"
close $channel
