# 80 MHz, one clock
create_clock -name clk -period 12.5 [get_ports clk_i]
# 0.25 ns for the clock itself and 1.0 ns held back for placement and routing. Synthesis
# spends any time left over on area, so the margin is kept only by asking for it.
set_clock_uncertainty 1.25 [get_clocks clk]

# Ports are registered on the far side: 30 % of the period outside, max and min
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set_input_delay  -clock clk -max 3.75 $non_clock_inputs
set_input_delay  -clock clk -min 0.50 $non_clock_inputs
set_output_delay -clock clk -max 3.75 [all_outputs]
set_output_delay -clock clk -min 0.50 [all_outputs]

# The asynchronous reset reaches only the reset synchronizer's flops, whose release is retimed on the clock
set_false_path -from [get_ports rst_ni]

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_4 $non_clock_inputs
