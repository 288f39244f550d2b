# Billow-CI timing constraints: one 61.44 MHz clock

set clk_period 16.276
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]

set in_ports [all_inputs -no_clocks]

# APB shares the clock with the host; 40 % of the period is the host's
set_input_delay -clock clk -max [expr 0.4 * $clk_period] $in_ports
set_input_delay -clock clk -min 0.5 $in_ports
set_output_delay -clock clk -max [expr 0.4 * $clk_period] [all_outputs]
set_output_delay -clock clk -min 0.5 [all_outputs]
set_load 0.02 [all_outputs]
