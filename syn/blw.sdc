# Billow-CI timing constraints: one 61.44 MHz clock

set clk_period 16.276
create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup keeps 0.25 ns for period jitter and the clock tree estimate before layout.
# A hold check launches and captures on the same edge, so jitter drops out and only
# 0.05 ns is kept for the skew and extraction error of the propagated tree. With the
# setup figure on hold too, the layout took some 27,000 hold buffers.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

set in_ports [all_inputs -no_clocks]

# APB shares the clock with the host; 40 % of the period is the host's
set_input_delay -clock clk -max [expr 0.4 * $clk_period] $in_ports
set_input_delay -clock clk -min 0.5 $in_ports
set_output_delay -clock clk -max [expr 0.4 * $clk_period] [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_load 0.02 [all_outputs]
