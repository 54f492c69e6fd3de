# Reset timing after placement

# Take back the reset exception of the synthesis constraints, because placement has now
# buffered the reset tree and its paths must meet the clock like any other input
unset_path_exceptions -from [get_ports rst_n]

# Constrain the reset as a data input
set reset_port [get_ports rst_n]
set clock_period [get_property [get_clocks clk] period]
set_input_delay -max [expr {0.30 * $clock_period}] -clock clk_ports $reset_port
set_input_delay -min 20 -clock clk_ports $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
