# CLOCK
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 15 [get_clocks clk]

# PORT BUDGETS
# Logic outside the block may take 30% of the period before an input and after
# an output. The fastest neighbour path is 5% of the period into an input, and
# the receiving register may need 2% of the period of hold beyond an output.
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min [expr {0.05 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min [expr {-0.02 * $clock_period}]

# The reset net has no buffers until placement has repaired it, so rst_ni gets
# its delays from the layout hook in reset_delays.tcl, ahead of clock tree
# synthesis. Timing it earlier would report recovery against one unbuffered net.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
