# =============================================================================
# gsv.sdc : clock and port timing of a unit in layout
# =============================================================================

# ASAP7 Liberty times are in picoseconds
set clock_period     3000.0
set input_delay_max   600.0
set input_delay_min    50.0
set output_delay_max  600.0
set launch_latency_min  80.0
set launch_latency_max 171.0

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Every input is launched by a register of a neighbouring unit, whose clock
# arrives after the insertion delay of that unit's own tree, as the clock of
# this unit's registers does. The input delays therefore refer to a virtual
# clock with that delay as source latency (-source, which the clock tree keeps).
# The figures are the earliest clock arrival at the fast corner and the latest
# at the slow corner on the output registers of a transform stage laid out
# against the clock port (cdc_fft_sdf64: 81.8 ps and 171.1 ps), the earliest
# rounded down.
create_clock -name i_clk_launch -period $clock_period
set_clock_latency -source -min $launch_latency_min [get_clocks i_clk_launch]
set_clock_latency -source -max $launch_latency_max [get_clocks i_clk_launch]

# -----------------------------------------------------------------------------
# Ports, maximum delay for setup and minimum delay for hold
# -----------------------------------------------------------------------------
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay  -max $input_delay_max  -clock i_clk_launch $data_inputs
set_input_delay  -min $input_delay_min  -clock i_clk_launch $data_inputs
set_output_delay -max $output_delay_max -clock i_clk [all_outputs]

# Every input is taken to hold until the earliest launch latency plus the
# minimum input delay after the edge, so every output is required to hold as
# long. The units are laid out apart, and this is the only check of hold on
# the driving side of the buses between them.
set output_delay_min [expr {-($launch_latency_min + $input_delay_min)}]
set_output_delay -min $output_delay_min -clock i_clk [all_outputs]
