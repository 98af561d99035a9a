# ============================================================================
# synth_units.tcl : gatesyn cell counts of evn_top by unit
# ============================================================================
# gatesyn tools/synth_units.tcl OUT_DIR SDC FILE_LIST [NAME=VALUE ..]
# The same settings as synth.tcl, with the units named in SYNTH_KEEP kept as
# modules, so that cells count per unit for the layout's partitioning.

if {[llength $argv] < 3} {
  error "usage: synth_units.tcl OUT_DIR SDC FILE_LIST \[NAME=VALUE ..\]"
}
set out_dir   [lindex $argv 0]
set sdc_file  [lindex $argv 1]
set file_list [lindex $argv 2]
set params    [lrange $argv 3 end]
set top       evn_top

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

set_keep_hierarchy {*}$::env(SYNTH_KEEP)
set_design_rules -no_loops -same_polarity
read_sdc $sdc_file

# ============================================================================
# Build and counts
# ============================================================================
synthesize

report_results            > $out_dir/results.rpt
report_cell_usage         > $out_dir/unit_cells.rpt
