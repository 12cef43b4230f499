# =============================================================================
# gsv.sdc : clock and port timing of every synthesized unit
# =============================================================================

# ASAP7 Liberty times are in picoseconds
set clock_period 3000.0
set input_delay  600.0
set output_delay 600.0

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  $input_delay  -clock i_clk $data_inputs
set_output_delay $output_delay -clock i_clk [all_outputs]
