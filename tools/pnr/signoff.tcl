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

# Mean clock arrival at the registers, the latency that the unit constraints should assume
set clock_total 0.0
set clock_count 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {[string is double -strict $arrival]} {
    set clock_total [expr {$clock_total + $arrival}]
    incr clock_count
  }
}
if {$clock_count > 0} {
  puts $out [format "clock_mean_WC %.1f" [expr {$clock_total / $clock_count}]]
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
