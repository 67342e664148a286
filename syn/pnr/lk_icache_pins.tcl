# Pins of lk_icache, read before the pins are placed (lk_icache.mk)

set block [ord::get_db_block]
set die [$block getDieArea]
set microns [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $microns}]

# Restart pins at the foot of the middle channel, where the RAM address pins meet
set restart_pins {}
for {set bit 0} {$bit < 116} {incr bit} {
  lappend restart_pins "i_restart\[$bit\]"
}
set_io_pin_constraint -pin_names $restart_pins \
  -region bottom:[expr {$middle - 25}]-[expr {$middle + 25}]

# The restart valid closes both ready outputs within the same cycle, so the three pins sit
# side by side and the path stays short
set_io_pin_constraint -pin_names {i_restart[116] o_fetch_ready o_probe_ready} \
  -region bottom:[expr {$middle + 26}]-[expr {$middle + 29}]
