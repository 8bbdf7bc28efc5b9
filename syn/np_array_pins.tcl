# =============================================================================
# np_array_pins.tcl  Ports of the store on the edge away from the groups
# =============================================================================

# The lane groups fill the east side of the die, so every port lies on the
# west edge, beside the core's logic, in a band at the middle height of the
# column. The clock port takes the middle of that band.

set pin_band   0.8
set band_limit 800.0

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

set die_low    [expr {double([$die yMin]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]
set middle     [expr {$die_low + $die_height / 2}]
set band       [expr {min($pin_band * $die_height, $band_limit)}]
set band_low   [expr {$middle - $band / 2}]
set band_high  [expr {$middle + $band / 2}]

place_pin -pin_name clk -layer M4 -force_to_die_boundary \
  -location [list [expr {double([$die xMin]) / $dbu}] $middle]

set names {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {$name ne "clk" && [$bterm getSigType] ni {POWER GROUND}} {
    lappend names $name
  }
}
set_io_pin_constraint -pin_names $names -region [format "left:%.2f-%.2f" $band_low $band_high]

puts [format "np_array_pins: %d ports on the west edge from %.1f to %.1f um" \
  [llength $names] $band_low $band_high]
