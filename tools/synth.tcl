# Synthesis as the flag form runs it, plus a path report: gatesyn tools/synth.tcl NAME=VALUE..

set options [dict create lib {} dont_use {} param {} threads 1]
foreach word $argv {
  set split [string first = $word]
  dict set options [string range $word 0 [expr {$split - 1}]] [string range $word [expr {$split + 1}] end]
}

# Source files of a list, with its nested lists in place
proc list_files {path} {
  set files {}
  set channel [open $path r]
  set words [regsub -all -line {(//|#).*$} [read $channel] ""]
  close $channel
  set words [regexp -all -inline {\S+} $words]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word in {-f -F}} {
      incr index
      lappend files {*}[list_files [lindex $words $index]]
    } else {
      lappend files $word
    }
  }
  return $files
}

foreach lib [dict get $options lib] {
  read_liberty $lib
}
set_dont_use [dict get $options dont_use]
set_design_rules -same_polarity
set_thread_count [dict get $options threads]

set read_args [list -top [dict get $options top]]
foreach {flag value} [dict get $options param] {
  lappend read_args -parameter $value
}
read_rtl {*}$read_args {*}[list_files [dict get $options filelist]]
read_sdc -read_dir [dict get $options sdc_dir] [dict get $options sdc]

synthesize -stages [dict get $options stages]
write_netlist [dict get $options netlist]
report_cell_usage > [dict get $options stat]

# The estimate behind FLOW-040, with its four worst paths of each kind. report_checks is left out,
# because its slack does not follow the estimate (1.5 ns apart at one lk_ifu endpoint).
report_estimate -path_count 4 > [dict get $options paths]

# Paths from an input port to an output port, one line for each pair of ports: the input, the
# output, the worst slack and how many output bits the input reaches. report_checks gives one
# line for each endpoint with the start of its worst path, so each input is asked alone. Reset
# is untimed in the unit constraints, so its paths do not show here.
if {[dict exists $options through]} {
  set buses [dict create]
  foreach port [all_inputs] {
    regsub {\[.*$} [get_full_name $port] {} bus
    dict set buses $bus 1
  }
  set scratch [dict get $options through].part
  set pairs [dict create]
  foreach bus [lsort [dict keys $buses]] {
    report_checks -from [get_ports $bus] -to [all_outputs] -format end -path_count 100000 > $scratch
    set channel [open $scratch r]
    set lines [split [read $channel] "\n"]
    close $channel
    foreach line $lines {
      if {[regexp {^Endpoint (\S+), slack (\S+), from } $line -> out slack]} {
        regsub {\[.*$} $out {} out
        set key [list $bus $out]
        if {[dict exists $pairs $key]} {
          lassign [dict get $pairs $key] worst count
          dict set pairs $key [list [expr {min($worst, $slack)}] [incr count]]
        } else {
          dict set pairs $key [list $slack 1]
        }
      } elseif {$line ni {"" "no path is found" "no path is named"}} {
        error "through-path report of $bus: unparsed line: $line"
      }
    }
  }
  file delete $scratch
  set channel [open [dict get $options through] w]
  puts $channel "input output worst_slack_ps output_bits"
  dict for {key value} $pairs {
    puts $channel "[join $key { }] [format %.1f [lindex $value 0]] [lindex $value 1]"
  }
  close $channel
}
