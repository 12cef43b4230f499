# =============================================================================
# post_cts.tcl : hold repair past the default buffer limit
# =============================================================================

# Wide input buses that go straight into RAM write pins need more hold buffers
# than the flow's own repair may insert (a fifth of the instances), so hold is
# repaired again here with a higher limit. Where hold is already met this
# inserts nothing.
repair_timing -hold -hold_margin 0 -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
