# ============================================================================
# synth.tcl : gatesyn synthesis for ASAP7, slow corner
# ============================================================================
# gatesyn tools/synth.tcl OUT_DIR SDC FILE_LIST TOP [NAME=VALUE ..]
# Serves the whole design (TOP evn_top) and each block of the layout alone.
# Libraries come from SYNTH_LIBS (standard cells first, macros last) and the
# barred cells from SYNTH_DONT_USE. Writes OUT_DIR/TOP.v and the reports.
# SYNTH_BOXES names modules that are kept as instances of hard blocks, whose
# timing models SYNTH_BOX_LIBS gives. SYNTH_STAGES, where set, is a folder
# for the inner stages that guide eqcheck, and OUT_DIR/registers.tsv then
# records the fate of every register bit. SYNTH_KEEP_REGISTERS, where set,
# keeps constant registers and registers equal to others.

# ============================================================================
# Arguments
# ============================================================================
if {[llength $argv] < 4} {
  error "usage: synth.tcl OUT_DIR SDC FILE_LIST TOP \[NAME=VALUE ..\]"
}
set out_dir   [lindex $argv 0]
set sdc_file  [lindex $argv 1]
set file_list [lindex $argv 2]
set top       [lindex $argv 3]
set params    [lrange $argv 4 end]

# File lists hold one file or one nested -f per line
proc expand_list {path} {
  set files {}
  set handle [open $path r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[string match "-f *" $line]} {
      set files [concat $files [expand_list [string trim [string range $line 2 end]]]]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

# ============================================================================
# Libraries
# ============================================================================
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
if {[info exists ::env(SYNTH_BOX_LIBS)]} {
  foreach lib $::env(SYNTH_BOX_LIBS) {
    read_liberty $lib
  }
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

# ============================================================================
# Design
# ============================================================================
set rtl_args [list -top $top]
foreach param $params {
  lappend rtl_args -parameter $param
}
if {[info exists ::env(SYNTH_BOXES)]} {
  foreach box $::env(SYNTH_BOXES) {
    lappend rtl_args -blackbox $box
  }
}
read_rtl {*}$rtl_args {*}[expand_list $file_list]

set_design_rules -no_loops -same_polarity
if {[info exists ::env(SYNTH_KEEP_REGISTERS)] && $::env(SYNTH_KEEP_REGISTERS) ne ""} {
  set_keep_registers
}
read_sdc $sdc_file

# ============================================================================
# Build
# ============================================================================
# SYNTH_BUILD_MARGIN, where set, is a setup uncertainty in ps that the logic
# is built with and that is taken off again before the reports, which time
# against the SDC alone.
set build_margin 0
if {[info exists ::env(SYNTH_BUILD_MARGIN)] && $::env(SYNTH_BUILD_MARGIN) ne ""} {
  set build_margin $::env(SYNTH_BUILD_MARGIN)
}
if {$build_margin > 0} {
  set_clock_uncertainty -setup $build_margin [all_clocks]
}
# The stages do not change the netlist
set stages_dir ""
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stages_dir $::env(SYNTH_STAGES)
  file delete -force $stages_dir
  file mkdir $stages_dir
}
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}
if {$build_margin > 0} {
  unset_clock_uncertainty -setup [all_clocks]
}

# ============================================================================
# Reports
# ============================================================================
report_results                          > $out_dir/results.rpt
report_worst_slack -max -digits 1       > $out_dir/worst_slack.rpt
report_design_area                      > $out_dir/area.rpt
report_cell_usage -flat                 > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/limits.rpt
# Every failing endpoint, or the worst one where none fails
if {[worst_slack -max] < 0} {
  report_checks -slack_max 0 -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.rpt
} else {
  report_checks -path_count 1 -format end -digits 1 > $out_dir/endpoints.rpt
}
report_checks -path_count 1000 -digits 1 > $out_dir/paths.rpt
report_self_check                       > $out_dir/self_check.rpt
if {$stages_dir ne ""} {
  write_register_record -flat $out_dir/registers.tsv
}

write_netlist $out_dir/$top.v
