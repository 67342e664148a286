# Clock delay at the root of a unit's tree, run by the layout flow after clock tree synthesis

# The assembled IFU has no clock tree above the units, so each unit's registers see the clock
# at the depth of its own tree. We delay the clock between the port and the tree with a chain of
# buffers until the register that the port times count from (the -reference_pin of unit.sdc)
# sees CLOCK_ARRIVAL_TARGET at WC, the same in every unit. A tree that is already deeper than
# the target fails the unit, because no chain can take time back.

set target $::env(CLOCK_ARRIVAL_TARGET)
set delay_cell [lindex $::env(CLOCK_DELAY_CELLS) 0]
set trim_cells [lrange $::env(CLOCK_DELAY_CELLS) 1 end]
set report [file join $::env(REPORTS_DIR) clock_root.txt]

# Reference register, from the constraints the step read
set sdc_file [file join $::env(RESULTS_DIR) 3_place.sdc]
set sdc [open $sdc_file]
set sdc_text [read $sdc]
close $sdc
if {![regexp {\-reference_pin \[get_pins \{([^\}]+)\}\]} $sdc_text -> reference_name] &&
    ![regexp {\-reference_pin \[get_pins ([^\s\]]+)\]} $sdc_text -> reference_name]} {
  error "clock_root: no -reference_pin in $sdc_file"
}
set reference [get_pins $reference_name]

set clock [lindex [all_clocks] 0]
set clock_port [lindex [get_property $clock sources] 0]
set port_net [get_nets -of_objects $clock_port]

set_propagated_clock [all_clocks]
estimate_parasitics -placement
set natural [get_property $reference arrival_max_rise]
if {![string is double -strict $natural]} {
  error "clock_root: no clock arrival at [get_full_name $reference]"
}
puts [format "clock_root: %s at %.1f ps at WC before the delay, target %.1f ps" \
  [get_full_name $reference] $natural $target]
if {$natural > $target} {
  error [format "clock_root: the tree reaches %s at %.1f ps, past the target of %.1f ps" \
    [get_full_name $reference] $natural $target]
}

# The chain sits beside the first cell of the tree, so the wire from the port stays as it was
set root_pin [lindex [get_pins -of_objects $port_net -filter "direction == input"] 0]
set root_inst [[ord::get_db_block] findInst [get_full_name [get_property $root_pin instance]]]
set root_box [$root_inst getBBox]
set location [list [ord::dbu_to_microns [$root_box xMin]] [ord::dbu_to_microns [$root_box yMin]]]

# Whole cells up to one short of the target, each put first after the port, then new sizes for
# the cells one at a time, each to the size that brings the arrival nearest the target
set arrival $natural
set step 0.0
set cells {}
while {$step == 0.0 || $target - $arrival >= $step} {
  set count [expr {$step == 0.0 ? 1 : max(1, int(($target - $arrival) / $step))}]
  if {[llength $cells] + $count > 100} {
    error "clock_root: 100 cells would not reach the target"
  }
  for {set index 0} {$index < $count} {incr index} {
    lappend cells [insert_buffer -buffer_cell $delay_cell -net $port_net -location $location \
      -buffer_name clock_delay -net_name clock_delay]
  }
  estimate_parasitics -placement
  set before $arrival
  set arrival [get_property $reference arrival_max_rise]
  set step [expr {($arrival - $before) / $count}]
  if {$step <= 0} {
    error "clock_root: a delay cell took no time"
  }
}

# A tree within half a cell of the target keeps no cell
if {[llength $cells] == 1 && $arrival - $target > $target - $natural} {
  remove_buffers $cells
  set cells {}
}

detailed_placement
estimate_parasitics -placement
set arrival [get_property $reference arrival_max_rise]
foreach cell $cells {
  if {abs($target - $arrival) < 1.0} {
    break
  }
  set best_master [get_property $cell ref_name]
  set best_arrival $arrival
  foreach master $trim_cells {
    replace_cell $cell $master
    set trial [get_property $reference arrival_max_rise]
    if {abs($target - $trial) < abs($target - $best_arrival)} {
      set best_master $master
      set best_arrival $trial
    }
  }
  replace_cell $cell $best_master
  set arrival [get_property $reference arrival_max_rise]
}
set_dont_touch $cells
foreach cell $cells {
  set_dont_touch [get_nets -of_objects [get_pins -of_objects $cell -filter "direction == output"]]
}

# Legal sites for the resized cells
detailed_placement
estimate_parasitics -placement
set arrival [get_property $reference arrival_max_rise]
set early [get_property $reference arrival_min_rise]

set out [open $report w]
puts $out "clock_reference_pin [get_full_name $reference]"
puts $out [format "clock_natural_WC %.1f" $natural]
puts $out "clock_delay_cells [llength $cells]"
puts $out [format "clock_cts_WC %.1f" $arrival]
puts $out [format "clock_cts_BC %.1f" $early]
close $out
puts [format "clock_root: %d cells, %.1f ps at WC, %.1f ps at BC" [llength $cells] $arrival $early]
