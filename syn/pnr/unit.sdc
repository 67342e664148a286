# Unit constraints for the layout runs, in picoseconds

set clock_period 2500
set clock_port i_clk

# Port budgets come from the whole IFU synthesized with its units kept (make budgets, which writes
# budgets.tcl beside this file). Each unit port bit takes the time at its border on the paths
# through it, stretched in proportion to delay until the worst of them fills the period, and a
# second time from the stretch over the period less the layout margin, for synthesis. The
# driver's output and the receiver's input on one net share each time, so on every path between
# two units the two budgets add up to no more than the period in layout, and to no more than the
# period less the margin in synthesis. Ports missing from the table (the clock, constants and
# ports that nothing timed reads) fall back to the shares below.
#
# Fallback shares by unit: input arrival and output required time as fractions of the period,
# and the clock latency of the neighbouring flops. The latency is added to every input time
# and taken off every output time, budgets included.
#
# The neighbours' flops sit on a balanced top-level tree, so their clock arrives about as late
# as the unit's own. Without that latency every input path of a deep tree misses hold by the
# depth of the tree and the repair pads thousands of register inputs, and every output that a
# register drives misses setup by it. The latencies are the mean clock arrival at the unit's
# registers after routing (lk_bp_dir 343 ps, lk_dec 104 ps), or else the mean of the tree's
# range at WC after clock tree synthesis (lk_bp_sel 205 to 217 ps, lk_btb 297 to 601, lk_itlb
# 166 to 171, lk_ras_ind 178 to 184, lk_align 254 in an earlier run), rounded to 50 ps. The
# other units are taken as 300 ps.
set port_budgets {
  default    {0.40 0.40 0}
  lk_dec     {0.40 0.40 100}
  lk_align   {0.40 0.40 250}
  lk_bp_dir  {0.40 0.40 350}
  lk_bp_sel  {0.30 0.30 200}
  lk_ras_ind {0.40 0.40 200}
  lk_itlb    {0.30 0.30 150}
  lk_btb     {0.30 0.30 450}
  lk_ftq     {0.30 0.30 300}
  lk_hist    {0.30 0.30 300}
  lk_icache  {0.30 0.30 300}
}

# Fastest clock-to-output of the flow's flops at the fast corner: DFFHQNx1_ASAP7_75t_R in
# asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib, QN falling 32.2 ps after a 5 ps clock edge into
# 0.72 fF. Every unit output is held to it after the unit's own clock, and every unit input
# assumes it, so the two runs on a net between units check the same hold window.
set flop_delay_min 32

set unit_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "default"}]
if {![dict exists $port_budgets $unit_name]} {
  set unit_name default
}
lassign [dict get $port_budgets $unit_name] input_share output_share latency

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# In layout a port between two units counts from the clock at one of the unit's own registers
# (-reference_pin), which stands for the neighbours' flops, so the latency of the table is
# dropped there. Every unit's layout delays its clock until that register sees the same arrival
# at WC, so the neighbours' flops do sit there. A single latency overstated the tree at BC by
# half and left input paths with a hold window at WC that the repair filled with buffers that
# setup then missed. Synthesis has no tree and keeps the table, with half the latency on the
# inputs' hold side, because at the fast corner the tree is only about half as deep (141 ps
# against 254 ps in align).
set reference {}
set layout 0
set output_delay_min [expr {-$flop_delay_min}]
set input_delay_min [expr {$latency / 2 + $flop_delay_min}]
if {[info exists ::env(UNIT_BUDGETS)]} {
  set clock_pins [all_registers -clock_pins]
  if {[llength $clock_pins] > 0} {
    set reference [list -reference_pin [lindex $clock_pins 0]]
    set layout 1
    set latency 0
    set input_delay_min $flop_delay_min
  }
}

# Ports that lk_ifu wires to its own ports, or to its own registers, which sit on the clock as it
# enters the IFU. lk_ifu.sdc times these from the ideal clock, so in layout they count from the
# unit's clock port instead of the reference register, with the same figures. The unit's
# registers then sit at the common clock arrival that the layout settings give every unit
# (CLOCK_ARRIVAL_TARGET), which the inputs' hold and the outputs' setup must pay for. The
# reset input of every unit is one of them.
set ifu_ports {
  lk_hist {i_boot_pc i_be_redirect_valid i_be_redirect i_csr_valid i_csr o_ev_redirect_be
    o_ev_redirect_dec o_ev_redirect_align}
  lk_ftq {i_retire_valid i_retire_ftq}
  lk_itlb {i_csr_valid i_csr o_l2_req_valid i_l2_req_ready o_l2_req i_l2_resp_valid i_l2_resp
    o_ev_miss}
  lk_icache {i_axi_arready o_axi_arvalid i_axi_rvalid o_axi_rready i_axi_r o_axi_ar o_ev_miss
    o_ev_conflict o_ev_parity}
  lk_dec {o_uop o_uop_valid i_uop_ready}
  lk_bp_sel {o_ev_override o_ev_misselect}
}
set unit_ifu_ports [list i_rst_n]
if {[dict exists $ifu_ports $unit_name]} {
  lappend unit_ifu_ports {*}[dict get $ifu_ports $unit_name]
}

# Fallback: one share for every data port, reset included. Layout splits the ports by their
# clock reference, and synthesis times them all alike.
set input_groups [list [all_inputs -no_clocks] $reference]
set output_groups [list [all_outputs] $reference]
if {$layout} {
  foreach name $unit_ifu_ports {
    if {[llength [get_ports -quiet [list $name "$name\[*\]"]]] == 0} {
      error "unit.sdc: $unit_name has no port $name"
    }
  }
  foreach kind {input output} {
    if {$kind eq "input"} {
      set objects [all_inputs -no_clocks]
    } else {
      set objects [all_outputs]
    }
    set ifu {}
    set inner {}
    foreach port $objects {
      regsub {\[[0-9]+\]$} [get_full_name $port] {} name
      if {$name in $unit_ifu_ports} {
        lappend ifu $port
      } else {
        lappend inner $port
      }
    }
    set ${kind}_groups [list $ifu {} $inner $reference]
  }
}
foreach {ports port_reference} $input_groups {
  if {[llength $ports] == 0} {
    continue
  }
  set_input_delay -max [expr {$latency + $input_share * $clock_period}] -clock core_clk \
    {*}$port_reference $ports
  set_input_delay -min $input_delay_min -clock core_clk {*}$port_reference $ports
}
foreach {ports port_reference} $output_groups {
  if {[llength $ports] == 0} {
    continue
  }
  set_output_delay -max [expr {$output_share * $clock_period - $latency}] -clock core_clk \
    {*}$port_reference $ports
  set_output_delay -min $output_delay_min -clock core_clk {*}$port_reference $ports
}

# Budgets of the unit's ports from the whole IFU, over the fallback. The layout flow reads a
# copy of this file elsewhere, so the settings name the table (UNIT_BUDGETS).
if {[info exists ::env(UNIT_BUDGETS)]} {
  set budget_file $::env(UNIT_BUDGETS)
} else {
  set budget_file [file join [file dirname [info script]] budgets.tcl]
}
if {![file exists $budget_file]} {
  error "port budget table $budget_file not found"
}
source $budget_file

# Synthesis keeps the layout margin as setup uncertainty (unit_synth.sdc). Its budget times
# come from the stretch over the period less that margin and hold it already, so an output's
# delay gives the margin back and the deadline is the table's own.
set output_margin [expr {$layout ? 0 : $budget_margin}]
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : ""}]
if {[dict exists $port_times $design_name]} {
  dict for {port timing} [dict get $port_times $design_name] {
    set direction [lindex $timing 0]
    foreach group [lrange $timing 1 end] {
      lassign $group layout_time synthesis_time bits
      set time [expr {$layout ? $layout_time : $synthesis_time}]
      set names {}
      foreach span $bits {
        if {$span eq "-"} {
          lappend names $port
          continue
        }
        lassign [split $span -] low high
        if {$high eq ""} {
          set high $low
        }
        for {set bit $low} {$bit <= $high} {incr bit} {
          lappend names "$port\[$bit\]"
        }
      }
      # A row of a port that the unit no longer has stays until the table is made again
      set ports [get_ports -quiet $names]
      if {[llength $ports] == 0} {
        puts "unit.sdc: $design_name has no port $port, its budget row is skipped"
        continue
      }
      set port_reference [expr {$port in $unit_ifu_ports ? {} : $reference}]
      if {$direction eq "input"} {
        set_input_delay -max [expr {$latency + $time}] -clock core_clk {*}$port_reference $ports
      } else {
        # A deadline within the hold window of the period end is moved earlier, so that no
        # output has a minimum delay above its maximum
        set delay [expr {max($clock_period - $output_margin - $time - $latency, $output_delay_min)}]
        set_output_delay -max $delay -clock core_clk {*}$port_reference $ports
      }
    }
  }
}
