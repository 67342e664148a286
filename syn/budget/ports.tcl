# Worst path through every port of every unit in the netlist with the units kept, and the
# unit ports each connects to, on standard output. Reads the environment: NETLIST, LIBS, SDC,
# TOP and UNITS (instance names).

foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)

# The unit layouts time without the margin that synthesis keeps for them
set_clock_uncertainty -setup 0 [all_clocks]

# Port names of one instance, buses once
proc instance_ports {instance} {
  set ports {}
  set iterator [[get_cells $instance] pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    regsub {\[[0-9]+\]$} [get_name $pin] "" name
    dict set ports $name [get_property $pin direction]
  }
  $iterator finish
  return $ports
}

foreach instance $::env(UNITS) {
  dict for {port direction} [instance_ports $instance] {
    set pins [get_pins $instance/$port]
    puts "PORT $instance $port $direction [llength $pins]"

    # The clock, and reset, which synthesis leaves untimed, have no budget
    if {$port in {i_clk i_rst_n}} {
      puts "CONN"
      puts "END"
      continue
    }

    # Other unit ports on the same nets
    set others {}
    foreach pin [get_pins -of_objects [get_nets -of_objects $pins]] {
      set name [get_full_name $pin]
      regsub {\[[0-9]+\]$} $name "" name
      if {![string match $instance/* $name]} {
        dict set others $name 1
      }
    }
    foreach port_ports [get_ports -quiet -of_objects [get_nets -of_objects $pins]] {
      dict set others "top/[get_full_name $port_ports]" 1
    }
    puts "CONN [dict keys $others]"

    report_checks -through $pins -format full -digits 1
    puts "END"
  }
}
