# ============================================================================
# pnr_wiring.tcl : open wires of the routed layout by laypnr
# ============================================================================
# Runs before the final report, on the filled layout. check_wiring follows
# the metal of every signal net and returns the count of opens, dead ends,
# rings and joints, of which the log lists the first 20.

set handle [open $::env(REPORTS_DIR)/6_wiring.rpt w]
puts $handle "wiring_faults [check_wiring]"
close $handle
