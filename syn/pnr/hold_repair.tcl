# ============================================================================
# hold_repair.tcl : hold repair past the flow's buffer limit
# ============================================================================
# Runs after clock tree synthesis and the flow's own repair. Every input that
# goes straight to a register or macro misses hold by the clock tree's
# insertion delay, and a block with thousands of them runs out of the flow's
# allowance of buffers (a fifth of its cells). The repair is run again here
# with three fifths, then the placement is legalized.

repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose

detailed_placement
check_placement -verbose
