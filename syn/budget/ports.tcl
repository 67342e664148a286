# Arrival and slack at every unit port bit of the IFU netlist with its units kept, for budgets.py.
# Reads the environment: NETLIST, LIBS, SDC, TOP and UNITS (instance names).

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# The setup uncertainty of the SDC stays: it is the margin kept for layout, and budgets.py
# takes it off the period that the budgets fill
set units $::env(UNITS)

# Whole netlist, for the record
puts "WNS [format %.1f [worst_slack -max]]"
puts "TNS [format %.1f [total_negative_slack -max]]"
report_checks -path_delay max -format full -fields {fanout cap slew} -digits 1

proc owner {pin} {
  global units
  if {[$pin is_top_level_port]} {
    return port
  }
  set head [lindex [split [get_full_name $pin] /] 0]
  return [expr {$head in $units ? $head : "top"}]
}

proc worst {pin property} {
  set values {}
  foreach edge {rise fall} {
    set value [get_property $pin ${property}_$edge]
    if {[string is double -strict $value] && abs($value) < 1e20} {
      lappend values $value
    }
  }
  return $values
}

# Arrival at the driver, and the least slack over the loads outside the driver's unit. Wires are
# ideal, so every load sees the driver's arrival, and a load's required time is that arrival plus
# its slack. A top-level port has no arrival property, so an input port takes the arrival of its
# loads, and an output port gives its slack through the port object.
proc net_times {net} {
  set driver_owner none
  set leaves {}
  foreach pin [sta::net_pins $net] {
    if {[$pin is_hierarchical]} {
      continue
    }
    lappend leaves $pin
    if {[$pin is_driver]} {
      set driver_owner [owner $pin]
    }
  }
  set arrivals {}
  set slacks {}
  set readers {}
  foreach pin $leaves {
    set pin_owner [owner $pin]
    if {[$pin is_top_level_port]} {
      if {[$pin is_load]} {
        lappend slacks {*}[worst [get_ports [get_full_name $pin]] slack_max]
        lappend readers port
      }
      continue
    }
    lappend arrivals {*}[worst $pin arrival_max]
    if {[$pin is_load] && $pin_owner ne $driver_owner} {
      lappend slacks {*}[worst $pin slack_max]
      lappend readers $pin_owner
    }
  }
  set arrival [expr {[llength $arrivals] ? [tcl::mathfunc::max {*}$arrivals] : "-"}]
  set slack [expr {[llength $slacks] ? [tcl::mathfunc::min {*}$slacks] : "-"}]
  set readers [lsort -unique $readers]
  return [list $driver_owner $arrival $slack [expr {[llength $readers] ? [join $readers ,] : "-"}]]
}

# One line a port bit: instance, pin, direction, driving unit, arrival, slack, reading units, net
foreach instance $units {
  set iterator [[get_cells $instance] pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    set name [get_name $pin]
    set direction [get_property $pin direction]
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq ""} {
      puts "BIT $instance $name $direction none - - - -"
      continue
    }
    lassign [net_times $net] driver_owner arrival slack readers
    if {[string is double -strict $arrival]} {
      set arrival [format %.1f $arrival]
    }
    if {[string is double -strict $slack]} {
      set slack [format %.1f $slack]
    }
    puts "BIT $instance $name $direction $driver_owner $arrival $slack $readers [get_full_name $net]"
  }
  $iterator finish
}

# Unit port of a leaf pin's net inside the unit
proc unit_port {pin instance} {
  foreach other [sta::net_pins [$pin net]] {
    if {[$other is_hierarchical]} {
      set name [get_full_name $other]
      if {[string first "$instance/" $name] == 0 && [llength [split $name /]] == 2} {
        regsub {\[[0-9]+\]$} [lindex [split $name /] 1] "" port
        return $port
      }
    }
  }
  return "?"
}

# Paths from an input to an output of one unit, by port pair, with the worst slack seen
foreach instance $units {
  set inputs [get_pins -quiet $instance/i_*]
  set outputs [get_pins -quiet $instance/o_*]
  if {![llength $inputs] || ![llength $outputs]} {
    continue
  }
  set ends [find_timing_paths -path_delay max -through $inputs -through $outputs \
    -group_path_count 2000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  set pairs {}
  foreach end $ends {
    set pins [lreverse [[$end path] pins]]
    set count [llength $pins]
    set first -1
    set last -1
    for {set index 1} {$index < $count - 1} {incr index} {
      set inside [expr {[owner [lindex $pins $index]] eq $instance}]
      if {$inside && [owner [lindex $pins [expr {$index - 1}]]] ne $instance} {
        set first $index
      }
      if {$inside && $first >= 0 && [owner [lindex $pins [expr {$index + 1}]]] ne $instance} {
        set last $index
        break
      }
    }
    if {$first < 0 || $last < 0} {
      continue
    }
    set from [unit_port [lindex $pins $first] $instance]
    set to [unit_port [lindex $pins $last] $instance]
    set slack [sta::format_time [$end slack] 1]
    if {![dict exists $pairs "$from $to"] || $slack < [dict get $pairs "$from $to"]} {
      dict set pairs "$from $to" $slack
    }
  }
  puts "THROUGH_COUNT $instance [llength $ends]"
  dict for {pair slack} $pairs {
    puts "THROUGH $instance $pair $slack"
  }
}
