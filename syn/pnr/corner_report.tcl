# ============================================================================
# corner_report.tcl : routed timing, constraints and routing completeness
# ============================================================================
# Runs after the final report, with the extracted parasitics loaded. Every
# section opens with a line "section NAME" so that a missing one is seen.

set ::corner_report_file $::env(REPORTS_DIR)/6_corner_checks.rpt
set handle [open $::corner_report_file w]
close $handle

proc corner_section {name} {
  set handle [open $::corner_report_file a]
  puts $handle "section $name"
  close $handle
}

proc corner_line {text} {
  set handle [open $::corner_report_file a]
  puts $handle $text
  close $handle
}

# ============================================================================
# Timing by corner
# ============================================================================
# Worst endpoint of each check, then every endpoint with negative slack,
# whose slacks add up to the total negative slack of that corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    corner_section "$check $corner worst"
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 1 -digits 2 -no_line_splits >> $::corner_report_file
    corner_section "$check $corner failing"
    report_checks -path_delay $delay -scenes $corner -format end \
      -slack_max -0.0001 -group_path_count 1000000 -endpoint_path_count 1 \
      -digits 2 -no_line_splits >> $::corner_report_file
    corner_section "$check $corner paths"
    report_checks -path_delay $delay -scenes $corner -format full \
      -group_path_count 3 -digits 2 -no_line_splits >> $::corner_report_file
  }
}

# ============================================================================
# Clocks and unconstrained endpoints
# ============================================================================
# The clocks as the layout times them, for comparison with the SDC. The
# result of check_setup is 1 when it finds no unconstrained endpoint. The
# endpoints without a setup or a hold check are then listed by corner.
corner_section "clocks"
report_clock_properties >> $::corner_report_file
corner_section "unconstrained"
set constrained [check_setup -verbose -unconstrained_endpoints >> $::corner_report_file]
corner_line "check_setup_clean $constrained"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    corner_section "unconstrained $check $corner"
    report_checks -unconstrained -path_group unconstrained -path_delay $delay \
      -scenes $corner -format end -group_path_count 1000000 -endpoint_path_count 1 \
      -digits 2 -no_line_splits >> $::corner_report_file
  }
}

# ============================================================================
# Routing completeness
# ============================================================================
# A signal net with two or more pins and no wire is unrouted
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
    if {$unrouted <= 20} {
      corner_line "unrouted net [$net getName]"
    }
  }
}
corner_section "routing"
corner_line "signal_nets $signal_nets"
corner_line "unrouted_nets $unrouted"
corner_line "design_is_routed [design_is_routed]"
corner_section "end"
