# Core clock constraints, in picoseconds

set clock_period 2500
set clock_port i_clk

# Ports are budgeted against neighbours that register both ends, so a port path may use at most
# 60% of the period. The earliest input stands for the fastest clock-to-output of a neighbour's
# flop at the fast corner (DFFHQNx1_ASAP7_75t_R, 32.2 ps in asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib).
# The output minimum is minus the largest hold time of that flop's D pin in the same library
# (31.7 ps), so an output must hold until the capturing register's hold has passed.
set input_delay_max [expr {0.4 * $clock_period}]
set input_delay_min 32
set output_delay_max [expr {0.4 * $clock_period}]
set output_delay_min -32

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Data ports, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock core_clk $data_inputs
set_input_delay -min $input_delay_min -clock core_clk $data_inputs
set_output_delay -max $output_delay_max -clock core_clk [all_outputs]
set_output_delay -min $output_delay_min -clock core_clk [all_outputs]

# Port electrical context, so that input slews and output loads are not ideal: a neighbour's
# port buffer drives each input, and each output drives four register inputs (0.62 fF each at
# the fast corner) with the wire to them left out
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.5 [all_outputs]
