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

# A unit with a deeper clock tree sets its own latency in config.mk
if {[info exists ::env(PORT_CLOCK_LATENCY)] && $::env(PORT_CLOCK_LATENCY) ne ""} {
  set port_clock_latency $::env(PORT_CLOCK_LATENCY)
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
