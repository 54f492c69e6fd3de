# Port timing on the unit's own clock tree

# Time every port against the clock pin of the register at the median insertion delay, because at
# integration the neighbouring units' registers sit on a tree balanced to this unit's own. The pin's
# arrival is propagated at each corner, so each corner gets its own port clock latency. The budgets
# are those of the synthesis constraints, and the reset is now buffered and timed as a data input.
set_propagated_clock [get_clocks clk]

# Pick the reference register
set arrivals {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend arrivals [list [get_property $pin arrival_max_rise] $pin]
}
if {[llength $arrivals] == 0} {
  error "port timing: no register clock pin found"
}
set arrivals [lsort -real -index 0 $arrivals]
set reference [lindex $arrivals [expr {[llength $arrivals] / 2}] 1]
puts "port timing: reference [get_full_name $reference] of [llength $arrivals] register clock pins,\
  arrival [format %.1f [get_property $reference arrival_min_rise]] to\
  [format %.1f [get_property $reference arrival_max_rise]] ps over the corners"

# Constrain the ports against it
set clock_period [get_property [get_clocks clk] period]
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set outputs [all_outputs]
unset_path_exceptions -from [get_ports rst_n]
unset_input_delay -clock clk_ports $inputs
unset_output_delay -clock clk_ports $outputs
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk -reference_pin $reference $inputs
set_input_delay -min 20 -clock clk -reference_pin $reference $inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk -reference_pin $reference $outputs
set_output_delay -min 20 -clock clk -reference_pin $reference $outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]

# Repair as the clock tree step would, now that the ports are timed. Lift the buffer cap, because
# hold repair of units whose inputs feed registers almost directly stops at it.
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
