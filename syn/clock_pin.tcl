# =============================================================================
# clock_pin.tcl  Clock port of a large unit at the middle of its lower edge
# =============================================================================

# The pin placer can put the clock port in a corner, and the tree then spans
# the die twice over. Fixing it at the middle of an edge cuts the longest way
# from the port to a register by about a third.

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

place_pin -pin_name clk -layer M5 -force_to_die_boundary \
  -location [list [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}] [expr {double([$die yMin]) / $dbu}]]
