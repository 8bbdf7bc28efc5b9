# =============================================================================
# upper_layer_rc.tcl  Resistance of M8 for the supply analysis
# =============================================================================

# The platform's estimate figures stop at M7, and the supply analysis takes a
# layer without them as one of zero resistance, which it refuses. A unit with
# supply straps on M8 gives M8 the resistance of a minimum-width wire from the
# platform's extraction rules.

set_layer_rc -layer M8 -resistance 0.00844656 -fitted
