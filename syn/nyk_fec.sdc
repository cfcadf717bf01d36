# 600 MHz, times in picoseconds (ASAP7 libraries)
set clock_period [expr {1.0e6 / 600}]
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port delays count from the clock at one of the block's own registers, which
# stands for the registers beyond the port on the same clock tree. Counted from
# the ideal edge, every input would miss hold by the depth of the tree once it
# is built.
set clock_pins [all_registers -clock_pins]
set reference {}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [lindex $clock_pins [expr {[llength $clock_pins] / 2}]]]
}

# Port budgets: a fifth of the cycle outside the block, both corners
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max [expr {$clock_period * 0.2}] {*}$reference $data_inputs
set_input_delay -clock clk -min 20 {*}$reference $data_inputs
set_output_delay -clock clk -max [expr {$clock_period * 0.2}] {*}$reference [all_outputs]
set_output_delay -clock clk -min 20 {*}$reference [all_outputs]

# Reset is a data input, timed like the others
