# ============================================================================
# block_synth.tcl : gatesyn synthesis of one layout block
# ============================================================================
# gatesyn tools/block_synth.tcl OUT_DIR SDC FILE_LIST TOP [NAME=VALUE ..]
# The settings of synth.tcl, with the top module given, so that each block
# of the layout is synthesized alone. Writes OUT_DIR/TOP.v.

if {[llength $argv] < 4} {
  error "usage: block_synth.tcl OUT_DIR SDC FILE_LIST TOP \[NAME=VALUE ..\]"
}
set out_dir   [lindex $argv 0]
set sdc_file  [lindex $argv 1]
set file_list [lindex $argv 2]
set top       [lindex $argv 3]
set params    [lrange $argv 4 end]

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
# Libraries and design
# ============================================================================
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)
set_thread_count $::env(SYNTH_THREADS)

set rtl_args [list -top $top]
foreach param $params {
  lappend rtl_args -parameter $param
}
read_rtl {*}$rtl_args {*}[expand_list $file_list]

set_design_rules -no_loops -same_polarity
read_sdc $sdc_file

# ============================================================================
# Build and reports
# ============================================================================
synthesize

report_results                          > $out_dir/results.rpt
report_design_area                      > $out_dir/area.rpt
report_cell_usage -flat                 > $out_dir/cells.rpt
report_memories                         > $out_dir/memories.rpt

write_netlist $out_dir/$top.v
