# 400 MHz at the slow corner; times in picoseconds
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold takes 25 ps rather than the setup figure. That is the register to
# register skew the clock tree reaches in these units (21 ps in the checker),
# and a propagated clock already carries the rest after the tree is built.
set_clock_uncertainty -hold 25 [get_clocks clk]

# PORTS
set_input_delay -max 500 -clock clk [all_inputs -no_clocks]
set_input_delay -min 50 -clock clk [all_inputs -no_clocks]
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

# The reset stays timed here. The flow buffers its net during placement, so
# recovery and removal at the register pins are checked from then on.
