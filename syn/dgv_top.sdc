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
# Port latency per unit
# -----------------------------------------------------------------------------

# Both corners read this one file, so the port latency of a unit is a single
# value between the insertion delay of its neighbours' trees at WC and at BC.
# Below it the inputs fall short of hold at WC, above it the outputs fall
# short of hold at BC, and hold repair makes up the rest.
#
# The lane group keeps the default. Its tree reaches its registers at 172 to
# 446 ps at WC and 114 to 263 ps at BC, but with 300 and 450 ps its routed
# outputs missed hold at BC by up to 7 and 15 ps.
#
# The tree of the store unit balances the core's registers against the tree
# inside each lane group, 446 to 504 ps at WC. It reached them at up to
# 698 ps at 16 rows and at 470 to 976 ps at 64 rows, but at about 460 ps at
# BC, and 600 ps lies between the two.
set unit_port_latency {
  dgv_np_array_flat    600
  dgv_np_array16_flat  600
}

# Layout names its unit and synthesis takes the default. Before the clock
# tree clk carries the same latency as the ports, so the value does not
# change the port timing of synthesis.
if {[info exists ::env(DESIGN_NAME)] && [dict exists $unit_port_latency $::env(DESIGN_NAME)]} {
  set port_clock_latency [dict get $unit_port_latency $::env(DESIGN_NAME)]
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Ports are timed against a virtual clock that reaches the registers of the
# neighbouring unit at the insertion delay of its tree, which in a balanced
# design matches the tree of this unit. A source latency is used because the
# flow drops the ideal latency of every clock once clocks are propagated.
create_clock -name port_clk -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks port_clk]

# The same latency as an ideal network latency on clk keeps registers and
# ports aligned before clock tree synthesis, and the real tree replaces it
set_clock_latency $port_clock_latency [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $input_delay_max  -clock port_clk $data_inputs
set_input_delay  -min $input_delay_min  -clock port_clk $data_inputs
set_output_delay -max $output_delay_max -clock port_clk [all_outputs]
set_output_delay -min $output_delay_min -clock port_clk [all_outputs]
