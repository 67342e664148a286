# RAM places of lk_icache (lk_icache.mk)

# Row address bits 12 and 13 of a restart arrive late and must reach every RAM in the same
# cycle, so the RAMs stand in three columns on each side of a channel up the middle of the die,
# turned so that their pins face the channel, with the restart pins at its foot. Outer columns
# are shorter, which keeps every address pin about as far from the foot of the channel. Each
# side holds two tag banks and the four data banks under them, and the ways of a bank stay
# together.
set channel 80.0
set macro_w 33.25
set row_pitch 48.6
set row_y0 12.15
set site 0.054

set columns_left {
  {t0 0.0 0.1 0.2 0.3 1.0 1.1}
  {1.2 1.3 t1 2.0 2.1 2.2}
  {2.3 3.0 3.1 3.2 3.3}
}
set columns_right {
  {t2 4.0 4.1 4.2 4.3 5.0 5.1}
  {5.2 5.3 t3 6.0 6.1 6.2}
  {6.3 7.0 7.1 7.2 7.3}
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($microns)}]
set core_ux [expr {[$core xMax] / double($microns)}]
set middle [expr {($core_lx + $core_ux) / 2.0}]

# Columns share what the channel leaves of each side, with equal gaps between them
set side [expr {$middle - $channel / 2.0 - $core_lx - 1.0}]
set gap [expr {($side - 3 * $macro_w) / 2.0}]

proc snap {x} {
  global site
  return [expr {round($x / $site) * $site}]
}

# Each RAM by its bank and way, or t and its tag bank. Names may carry escaped brackets.
set rams [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {g_tag_bank\\?\[(\d+)\\?\]} $name -> tag]} {
    dict set rams t$tag $name
  } elseif {[regexp {g_bank\\?\[(\d+)\\?\]\.g_way\\?\[(\d+)\\?\]} $name -> bank way]} {
    dict set rams $bank.$way $name
  }
}

proc place_column {rams column x flip} {
  global row_y0 row_pitch
  set y $row_y0
  foreach key $column {
    place_macro -macro_name [dict get $rams $key] -location [list $x $y] -orientation $flip
    set y [expr {$y + $row_pitch}]
  }
}

# Left side mirrored so that the pins face right, towards the channel
for {set i 0} {$i < 3} {incr i} {
  set x [snap [expr {$middle - $channel / 2.0 - ($i + 1) * $macro_w - $i * $gap}]]
  place_column $rams [lindex $columns_left $i] $x MY
}

# Right side as drawn, pins on the left
for {set i 0} {$i < 3} {incr i} {
  set x [snap [expr {$middle + $channel / 2.0 + $i * ($macro_w + $gap)}]]
  place_column $rams [lindex $columns_right $i] $x R0
}
