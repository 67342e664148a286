# Unit constraints for the layout runs, in picoseconds

set clock_period 2500
set clock_port i_clk

# Port budgets by unit: input arrival and output required time as fractions
# of the period, and the clock latency of the neighbouring flops. A unit
# registered at its ports keeps the IFU's own 40%. The units with a 30% share
# pass a same-cycle path from an input to an output (the FTQ read port, the
# P1 to L0 bypass, the P2 select, the ITLB lookup), so the neighbours get 30%
# each and the path through the unit 40% of the period.
#
# The neighbours' flops sit on a balanced top-level tree, so their clock
# arrives about as late as the unit's own. Without that latency every input
# path of a deep tree misses hold by the depth of the tree, and the repair
# pads thousands of register inputs with buffers. The units with a latency
# here have trees of 300 ps or more (btb and ftq as measured in a first
# layout run, rounded to 50 ps; icache, hist and align taken as the same
# size). Trees under 200 ps are left at 0, where the repair pads the few
# short input paths cheaply.
set port_budgets {
  default    {0.40 0.40 0}
  lk_align   {0.40 0.40 300}
  lk_bp_sel  {0.30 0.30 0}
  lk_itlb    {0.30 0.30 0}
  lk_btb     {0.30 0.30 500}
  lk_ftq     {0.30 0.30 300}
  lk_hist    {0.30 0.30 300}
  lk_icache  {0.30 0.30 300}
}

# Fastest clock-to-output of a neighbouring flop. The hold checks take half
# the latency, because at the fast corner the tree is only about half as deep
# (141 ps against 254 ps in align); with the full latency the outputs of
# align missed hold at BC by up to 9 ps.
set flop_delay_min 50

set unit_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "default"}]
if {![dict exists $port_budgets $unit_name]} {
  set unit_name default
}
lassign [dict get $port_budgets $unit_name] input_share output_share latency

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Data ports, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$latency + $input_share * $clock_period}] -clock core_clk $data_inputs
set_input_delay -min [expr {$latency / 2 + $flop_delay_min}] -clock core_clk $data_inputs
set_output_delay -max [expr {$output_share * $clock_period - $latency}] -clock core_clk [all_outputs]
set_output_delay -min [expr {$flop_delay_min - $latency / 2}] -clock core_clk [all_outputs]
