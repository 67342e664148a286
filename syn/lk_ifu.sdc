# Core clock constraints, in picoseconds

set clock_period 2500
set clock_port i_clk

# Ports are budgeted against neighbours that register both ends, so a port
# path may use at most 60% of the period. The minimum of 50 ps stands for
# the fastest clock-to-output of a neighbour's flop.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min 50

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Data ports, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]
