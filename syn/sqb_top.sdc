# Snoqualmie-BNN timing constraints (ASAP7, times in picoseconds)

set clock_period 2222
set input_max [expr {0.30 * $clock_period}]
set input_min 20
set output_max [expr {0.30 * $clock_period}]
set output_min 20

# Ports are timed against the registers of the neighbouring units. Until the clock tree is
# built, a virtual clock with the core clock's ideal latency stands for them. The layout then
# times each port against the clock pin of one of the unit's own registers at each corner,
# because at integration the neighbours' registers sit on a tree balanced to the unit's own.
# The budgets do not add up between two units, since each side may take 70% of the period, so
# the paths between units are timed whole only in the synthesis of the block.
set port_clock_latency 100

# Define the core clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Give the clock the same latency until its tree is built
set_clock_latency $port_clock_latency [get_clocks clk]

# Time the ports on a virtual clock. Its latency is a source latency, because a network
# latency is dropped once the clocks are propagated.
create_clock -name clk_ports -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks clk_ports]
set_clock_uncertainty 50 [get_clocks clk_ports]

# Constrain data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $input_max -clock clk_ports $data_inputs
set_input_delay -min $input_min -clock clk_ports $data_inputs
set_output_delay -max $output_max -clock clk_ports [all_outputs]
set_output_delay -min $output_min -clock clk_ports [all_outputs]
set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset is not buffered until placement, so only data pins are timed before it
set_false_path -from [get_ports rst_n]
