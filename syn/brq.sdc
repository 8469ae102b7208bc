# Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 1667
set io_max 500
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# INPUTS
# The reset is synchronous, so rst_n is timed like any other data input.
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs

# OUTPUTS
# The minimum output delay is negative, so that the receiver's hold time of io_min is checked.
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min [expr {-$io_min}] [all_outputs]
