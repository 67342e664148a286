# Timing of lk_ifu assembled from the routed unit netlists, at the WC and BC corners
#
# Environment: TOP_NETLIST (lk_ifu with the units as instances), UNITS (instance=directory of
# the unit's 6_final.v and 6_final.spef), WC_LIBS, BC_LIBS, SDC and REPORT_DIR. The wires
# between units, the clock's included, are ideal: only the parasitics extracted inside each unit
# are read.

set units {}
foreach word $::env(UNITS) {
  lassign [split $word =] instance directory
  foreach name {6_final.v 6_final.spef} {
    if {![file exists [file join $directory $name]]} {
      error "$instance: [file join $directory $name] not found"
    }
  }
  lappend units $instance $directory
}
if {![file exists $::env(TOP_NETLIST)]} {
  error "$::env(TOP_NETLIST) not found"
}

define_corners WC BC
foreach lib $::env(WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIBS) {
  read_liberty -corner BC $lib
}

read_verilog $::env(TOP_NETLIST)
foreach {instance directory} $units {
  read_verilog [file join $directory 6_final.v]
}
link_design lk_ifu
read_sdc $::env(SDC)

# Each unit's clock tree is in its netlist, so the clock is propagated from the IFU's port
set_propagated_clock [all_clocks]
foreach {instance directory} $units {
  read_spef -path $instance [file join $directory 6_final.spef]
}

set report_dir $::env(REPORT_DIR)
file mkdir $report_dir
set summary [open [file join $report_dir summary.txt] w]
foreach {side option} {setup -max hold -min} {
  foreach corner {WC BC} {
    set slack [worst_slack $option -corner $corner]
    set total [total_negative_slack $option -corner $corner]
    puts $summary [format "%s_%s_wns %.1f" $side $corner $slack]
    puts $summary [format "%s_%s_tns %.1f" $side $corner $total]
    report_checks -path_delay [string range $option 1 end] -corner $corner -group_path_count 5 \
      -fields {slew cap fanout} -digits 1 > [file join $report_dir ${side}_${corner}.rpt]
  }
}

# Hold on the nets between units on its own: the worst path out of a unit output into a register.
# The unit runs check each side of such a net against a shared figure, and this checks the whole
# path with both trees in it.
set unit_outputs {}
foreach {instance directory} $units {
  lappend unit_outputs {*}[get_pins -quiet $instance/o_*]
}
if {![llength $unit_outputs]} {
  error "no unit output pin found"
}
foreach corner {WC BC} {
  set ends [find_timing_paths -path_delay min -corner $corner -through $unit_outputs \
    -to [all_registers -data_pins] -group_path_count 1 -endpoint_path_count 1]
  if {![llength $ends]} {
    error "no hold path between units at $corner"
  }
  puts $summary [format "hold_%s_between_units %.1f" $corner \
    [sta::format_time [[lindex $ends 0] slack] 1]]
  report_checks -path_delay min -corner $corner -through $unit_outputs \
    -to [all_registers -data_pins] -group_path_count 5 -digits 1 \
    > [file join $report_dir hold_${corner}_between_units.rpt]
}

# Unannotated nets would be timed as ideal wires inside a unit, so count them
report_parasitic_annotation > [file join $report_dir annotation.rpt]

# No top-level tree balances the units. Each unit's layout delays its clock to one arrival at
# WC, so the mean clock arrival at each unit's registers is written, late at WC and early at BC,
# to show how much of a slack between units is skew between their trees
array set clock_sum_WC {}
array set clock_sum_BC {}
array set clock_count {}
foreach pin [all_registers -clock_pins] {
  set instance [lindex [split [get_full_name $pin] /] 0]
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {[string is double -strict $late] && [string is double -strict $early]} {
    if {![info exists clock_count($instance)]} {
      set clock_sum_WC($instance) 0.0
      set clock_sum_BC($instance) 0.0
      set clock_count($instance) 0
    }
    set clock_sum_WC($instance) [expr {$clock_sum_WC($instance) + $late}]
    set clock_sum_BC($instance) [expr {$clock_sum_BC($instance) + $early}]
    incr clock_count($instance)
  }
}
foreach {instance directory} $units {
  if {![info exists clock_count($instance)]} {
    error "$instance: no register clock pin with an arrival"
  }
  puts $summary [format "clock_mean_%s %.1f" $instance \
    [expr {$clock_sum_WC($instance) / $clock_count($instance)}]]
}
foreach {instance directory} $units {
  puts $summary [format "clock_mean_BC_%s %.1f" $instance \
    [expr {$clock_sum_BC($instance) / $clock_count($instance)}]]
}
close $summary
