# =============================================================================
# hold_buffers.tcl : hold repair after the clock tree, larger buffer budget
# =============================================================================

# The flow's repair after the clock tree stops at a buffer count of 20 % of the
# instances. A unit whose input buses go straight to macro write pins needs
# more than that, so the repair is run again here with a limit of 100 %.
set margin 0
if {[info exists ::env(HOLD_SLACK_MARGIN)]} { set margin $::env(HOLD_SLACK_MARGIN) }

estimate_parasitics -placement
repair_timing -hold -hold_margin $margin -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
