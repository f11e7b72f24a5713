# 400 MHz at the slow corner; times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Ports: a fifth of the period outside. The minimum delays assume 50 ps of
# outside logic at every port, a hold credit rather than a margin. Synthesis
# does not time hold, and the layouts set minimum delays of their own.
set_input_delay -max 500 -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset is asynchronous and has no buffer tree before placement, so only
# data pins are timed until the flow builds it.
set_false_path -from [get_ports rst_ni]
