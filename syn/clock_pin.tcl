# =============================================================================
# clock_pin.tcl  Clock port of a large unit at the middle of its lower edge
# =============================================================================

# The pin placer put the clock port of the store in a corner, so its tree
# spanned the whole die twice over. Fixing it at the middle of an edge cuts the
# longest way from the port to a register by about a third.

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

place_pin -pin_name clk -layer $::env(IO_PLACER_V) -force_to_die_boundary \
  -location [list [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}] [expr {double([$die yMin]) / $dbu}]]
