# =============================================================================
# dgv_top.sdc  Timing constraints of the stereo depth engine
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries
set clock_period     2500
set clock_port       clk
set input_delay_max  500
set input_delay_min  50
set output_delay_max 500
set output_delay_min 50

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

create_clock -name clk -period $clock_period [get_ports $clock_port]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
