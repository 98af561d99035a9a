# ============================================================================
# hold_repair_pool.tcl : hold repair of the pooling parents after the tree
# ============================================================================
# Runs after clock tree synthesis and the flow's own repair. Each of the
# pooling parents' thousand or more input bits reaches a register some 600 ps
# down the clock tree, against the 50 ps minimum of the port budget, and its
# chain of hold buffers outgrows the repair's largest allowance of one
# buffer per cell. The repair is therefore run up to three times, each
# allowance counted from the cells of the last, and stops early once hold is
# met. A round that uses up its allowance ends with RSZ-0060, which is taken
# as the end of that round. The placement is then legalized.

for {set round 1} {$round <= 3} {incr round} {
  if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
                -max_buffer_percent 100 -verbose} message]} {
    if {![string match "*RSZ-0060*" $message]} {
      error $message
    }
    puts "hold repair round $round used up its allowance"
  }
  if {[worst_slack -min] >= 0.0} {
    break
  }
}

detailed_placement
check_placement -verbose
