# Target array macros, placed by hand (lk_btb.mk)

set block [ord::get_db_block]
set core [$block getCoreArea]
set microns [$block getDbUnitsPerMicron]
set core_lx [expr {[$core xMin] / double($microns)}]
set core_ly [expr {[$core yMin] / double($microns)}]
set core_ux [expr {[$core xMax] / double($microns)}]
set core_uy [expr {[$core yMax] / double($microns)}]

set macro_w 33.25
set macro_h 84.0
set ways 4
set stack_gap 0.6

# Ways stand back to back half a micron apart. Obstructions of two macros that snapping left a
# nanometre apart broke the metal spacing rule, so the columns never abut.
set back_gap 0.54

# Channels between the two columns of a way take the width the columns leave, less 0.2 um that
# keeps the last column inside the core after snapping
set channel [expr {($core_ux - $core_lx - 0.2 - 2 * $ways * $macro_w - ($ways - 1) * $back_gap) /
  $ways}]

proc btb_macro {way copy row} {
  return "g_way\\\[$way\\\].u_way.g_copy\\\[$copy\\\].g_row\\\[$row\\\].u_ram.g_macros.g_row\\\[0\\\].g_col\\\[0\\\].g_fakeram7_256x256.u_macro"
}

# Copy 0 in the lower band, copy 1 in the upper one, pins facing the channel of the way
for {set way 0} {$way < $ways} {incr way} {
  set left_x [expr {$core_lx + $way * (2 * $macro_w + $channel + $back_gap)}]
  set right_x [expr {$left_x + $macro_w + $channel}]
  foreach copy {0 1} {
    # Rows 0 and 1 next to the middle, rows 2 and 3 behind them
    if {$copy == 0} {
      set near_y [expr {$core_ly + $macro_h + $stack_gap}]
      set far_y $core_ly
      set left_orient MY
      set right_orient R0
    } else {
      set near_y [expr {$core_uy - 2 * $macro_h - $stack_gap}]
      set far_y [expr {$core_uy - $macro_h}]
      set left_orient R180
      set right_orient MX
    }
    place_macro -macro_name [btb_macro $way $copy 0] -location [list $left_x $near_y] \
      -orientation $left_orient
    place_macro -macro_name [btb_macro $way $copy 1] -location [list $right_x $near_y] \
      -orientation $right_orient
    place_macro -macro_name [btb_macro $way $copy 2] -location [list $left_x $far_y] \
      -orientation $left_orient
    place_macro -macro_name [btb_macro $way $copy 3] -location [list $right_x $far_y] \
      -orientation $right_orient
  }
}
