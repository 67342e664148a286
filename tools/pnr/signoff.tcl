# Sign-off figures of a routed unit, run by the layout tool after the final report

set summary [file join $::env(REPORTS_DIR) signoff.txt]
set out [open $summary w]

# Timing at each corner, on the extracted parasitics of the final report
foreach corner {WC BC} {
  foreach {side option} {setup -max hold -min} {
    puts $out [format "%s_%s_wns %.1f" $side $corner [worst_slack $option -corner $corner]]
    puts $out [format "%s_%s_tns %.1f" $side $corner [total_negative_slack $option -corner $corner]]
  }
}

# Routing completeness: a signal net with two or more pins and no wire is open
set open_nets 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $out "signal_nets $signal_nets"
puts $out "open_nets $open_nets"

set macros 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && [$master getType] ni {CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Mean clock arrival at the registers, late at WC and early at BC
set clock_total_WC 0.0
set clock_total_BC 0.0
set clock_count 0
foreach pin [all_registers -clock_pins] {
  set late [get_property $pin arrival_max_rise]
  set early [get_property $pin arrival_min_rise]
  if {[string is double -strict $late] && [string is double -strict $early]} {
    set clock_total_WC [expr {$clock_total_WC + $late}]
    set clock_total_BC [expr {$clock_total_BC + $early}]
    incr clock_count
  }
}
if {$clock_count > 0} {
  puts $out [format "clock_mean_WC %.1f" [expr {$clock_total_WC / $clock_count}]]
  puts $out [format "clock_mean_BC %.1f" [expr {$clock_total_BC / $clock_count}]]
}

# Arrival at the register that the port times count from, which the layout settings set to
# CLOCK_ARRIVAL_TARGET at WC after the clock tree. A missing figure is left out and fails the unit.
set sdc_file [file join $::env(RESULTS_DIR) 6_1_fill.sdc]
set reference_name {}
if {[file exists $sdc_file]} {
  set sdc [open $sdc_file]
  set sdc_text [read $sdc]
  close $sdc
  if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference_name]} {
    regexp {\-reference_pin \[get_pins ([^\s\]]+)\]} $sdc_text -> reference_name
  }
}
set reference [expr {$reference_name eq "" ? {} : [get_pins -quiet $reference_name]}]
if {[llength $reference] == 1} {
  set late [get_property $reference arrival_max_rise]
  set early [get_property $reference arrival_min_rise]
  if {[string is double -strict $late] && [string is double -strict $early]} {
    puts $out [format "clock_reference_WC %.1f" $late]
    puts $out [format "clock_reference_BC %.1f" $early]
  }
}
if {[info exists ::env(CLOCK_ARRIVAL_TARGET)]} {
  puts $out "clock_target $::env(CLOCK_ARRIVAL_TARGET)"
}
close $out

# Worst paths for the record
report_checks -path_delay max -corner WC -group_path_count 3 -fields {slew cap fanout} -digits 1 > [file join $::env(REPORTS_DIR) signoff_setup_WC.rpt]
report_checks -path_delay min -corner BC -group_path_count 3 -digits 1 > [file join $::env(REPORTS_DIR) signoff_hold_BC.rpt]
report_checks -path_delay min -corner WC -group_path_count 3 -digits 1 > [file join $::env(REPORTS_DIR) signoff_hold_WC.rpt]
report_checks -path_delay max -corner BC -group_path_count 3 -digits 1 > [file join $::env(REPORTS_DIR) signoff_setup_BC.rpt]

# Setup once more with reset untimed, to tell paths from the reset input apart from the rest.
# These figures are for diagnosis only and do not decide the unit.
set_false_path -from [get_ports -quiet i_rst_n]
set out [open $summary a]
foreach corner {WC BC} {
  puts $out [format "setup_%s_wns_without_reset %.1f" $corner [worst_slack -max -corner $corner]]
}
close $out
report_checks -path_delay max -corner WC -group_path_count 3 -fields {slew cap fanout} -digits 1 > [file join $::env(REPORTS_DIR) signoff_setup_WC_without_reset.rpt]
