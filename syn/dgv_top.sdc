# =============================================================================
# dgv_top.sdc  Timing constraints of the stereo depth engine
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries
set clock_period       2500
set clock_port         clk
set input_delay_max    500
set input_delay_min    50
set output_delay_max   500
set output_delay_min   50
set port_clock_latency 150

# -----------------------------------------------------------------------------
# Port reference per unit
# -----------------------------------------------------------------------------

# Ports are timed against a virtual clock that reaches the registers of the
# neighbouring unit at the insertion delay of its tree, which in a balanced
# design matches the tree of this unit. Its one latency holds at both
# corners, although every tree is shorter at BC. Where the two corners
# differ by far, the ports are timed instead against the clock at a register
# of the unit, which follows the corner.
#
# The tree of the store unit balances its core against the tree inside each
# lane group, and reaches the registers of the core at 885 to 935 ps at WC
# and 510 to 555 ps at BC (make pnr UNIT=dgv_np_array_flat). Against one
# latency of 600 ps every input took up to 400 ps of hold buffers at WC, and
# these buffers made the setup misses of the port paths. Any register of the
# core's sequencer stands for all, and the first is taken.
#
# The lane group keeps the virtual clock at the default latency. Its tree
# reaches its registers at 172 to 446 ps at WC and 114 to 263 ps at BC, but
# with 300 and 450 ps its routed outputs missed hold at BC by up to 7 and
# 15 ps.
set unit_reference {
  dgv_np_array_flat    *u_core.u_seq.*/CLK
  dgv_np_array16_flat  *u_core.u_seq.*/CLK
}

# Only layout names its unit, so synthesis times every unit against the
# virtual clock
set reference_pin {}
if {[info exists ::env(DESIGN_NAME)] && [dict exists $unit_reference $::env(DESIGN_NAME)]} {
  set reference_pattern [dict get $unit_reference $::env(DESIGN_NAME)]
  set reference_pins    [get_pins -quiet -hierarchical $reference_pattern]
  if {[llength $reference_pins] == 0} {
    error "no reference register $reference_pattern in $::env(DESIGN_NAME)"
  }
  set reference_pin [lindex $reference_pins 0]
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports $clock_port]

# A source latency is used because the flow drops the ideal latency of every
# clock once clocks are propagated. The same latency as an ideal network
# latency on clk keeps registers and ports aligned before clock tree
# synthesis, and the real tree replaces it. An ideal clock reaches a
# reference register at no latency, so there clk takes none.
if {$reference_pin eq ""} {
  create_clock -name port_clk -period $clock_period
  set_clock_latency -source $port_clock_latency [get_clocks port_clk]
  set_clock_latency $port_clock_latency [get_clocks clk]
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

if {$reference_pin eq ""} {
  set port_reference [list -clock port_clk]
} else {
  set port_reference [list -clock clk -reference_pin $reference_pin]
}

set_input_delay  -max $input_delay_max  {*}$port_reference $data_inputs
set_input_delay  -min $input_delay_min  {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min {*}$port_reference [all_outputs]
