# =============================================================================
# hold_repair.tcl : hold repair with a larger buffer allowance
# =============================================================================

# Hold buffers up to 40% of the instance count
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose

# Legal rows for the added buffers
detailed_placement
check_placement -verbose
