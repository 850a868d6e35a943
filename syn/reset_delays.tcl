# Same budget as the data inputs in constraints.sdc: 30% of the period at most
# and 5% at least outside the block.
set clock_period [get_property [get_clocks clk] period]
set reset_port [get_ports rst_ni]

set_input_delay -max [expr {0.30 * $clock_period}] -clock clk $reset_port
set_input_delay -min [expr {0.05 * $clock_period}] -clock clk $reset_port
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
