# 80 MHz, one clock
create_clock -name clk -period 12.5 [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

# Ports face registers of the neighbouring units: 30 % of the period outside, max and min.
# The reset arrives from the block's reset synchronizer and is timed like any other input.
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -clock clk -max 3.75 $non_clock_inputs
set_input_delay  -clock clk -min 0.50 $non_clock_inputs
set_output_delay -clock clk -max 3.75 [all_outputs]
set_output_delay -clock clk -min 0.50 [all_outputs]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 $non_clock_inputs
