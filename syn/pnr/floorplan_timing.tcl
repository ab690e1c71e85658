# =============================================================================
# floorplan_timing.tcl : data pins only before placement
# =============================================================================

# The synchronized reset reaches every register on one net that gets its
# buffer tree during placement. Timed unbuffered, its recovery checks would
# send the floorplan repair after a net that placement rebuilds anyway.
set ::sta_recovery_removal_checks_enabled 0
