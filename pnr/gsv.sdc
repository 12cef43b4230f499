# =============================================================================
# gsv.sdc : clock and port timing of a unit in layout
# =============================================================================

# ASAP7 Liberty times are in picoseconds
set clock_period     3000.0
set input_delay_max   600.0
set input_delay_min    50.0
set output_delay_max  600.0
set output_delay_min    0.0

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Ports, maximum delay for setup and minimum delay for hold
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $input_delay_max  -clock i_clk $data_inputs
set_input_delay  -min $input_delay_min  -clock i_clk $data_inputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]
