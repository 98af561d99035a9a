# ============================================================================
# slice_row.tcl : accumulator slices in two facing rows around a channel
# ============================================================================
# The first half of the slices abut in a row along the bottom of the core,
# pins up, and the second half in a row along its top, turned over so that
# their pins face down. The parent's own cells take the channel between the
# rows, where each net of the row constants reaches every slice within half
# the span of one long row. The input stage stands in the top right-hand
# corner, an output stage placed whole in the bottom one, and other hard
# blocks in a column beside the slices, level with the channel. The input
# stage keeps a margin from the core's top and right-hand edges, because its
# pins lie on all four sides and the wires from its top and right-hand pins
# must pass round it. Every block origin lies on a step of 1.728 um across and
# 4.32 um up from the die's corner, which every routing track and cell row
# repeats, so each block's pins stay on the parent's tracks.
set step_x 1.728
set step_y 4.32
set gap    17.28
set margin 25.92

proc snap_up {value step} {
  return [expr {ceil($value / $step - 1e-6) * $step}]
}

proc snap_down {value step} {
  return [expr {floor($value / $step + 1e-6) * $step}]
}

proc place_block {inst x y orient} {
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient -exact
  $inst setPlacementStatus FIRM
}

proc width_of {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getWidth]]
}

proc height_of {inst} {
  return [ord::dbu_to_microns [[$inst getMaster] getHeight]]
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

# Slices by the index in their names
set slices {}
set in_stage ""
set out_stage ""
set others {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  switch [[$inst getMaster] getName] {
    evn_pool_acc_slice {
      regexp {([0-9]+)[^0-9]*$} [$inst getName] -> index
      lappend slices [list $index $inst]
    }
    evn_pool_in {
      set in_stage $inst
    }
    evn_pool_out {
      set out_stage $inst
    }
    default {
      lappend others [list [$inst getName] $inst]
    }
  }
}
set slices [lsort -integer -index 0 $slices]
set others [lsort -index 0 $others]

# Slice rows
set per_row [expr {([llength $slices] + 1) / 2}]
set x0 [snap_up $core_lx $step_x]
set y0 [snap_up $core_ly $step_y]
set slice_h [height_of [lindex $slices 0 1]]
set y1 [snap_down [expr {$core_uy - $slice_h}] $step_y]
set channel [expr {$y1 - $y0 - $slice_h}]
set slices_ux $x0
foreach entry $slices {
  set index [lsearch -exact $slices $entry]
  set inst [lindex $entry 1]
  set column [expr {$index % $per_row}]
  set x [expr {$x0 + $column * [snap_up [width_of $inst] $step_x]}]
  if {$index < $per_row} {
    place_block $inst $x $y0 R0
  } else {
    place_block $inst $x $y1 MX
  }
  set slices_ux [expr {max($slices_ux, $x + [width_of $inst])}]
}
if {$channel < 0.0 || $slices_ux > $core_ux + 1e-6} {
  error "slice rows of [format {%.3f by %.3f} [expr {$slices_ux - $x0}] \
    [expr {$y1 + $slice_h - $y0}]] um exceed the core"
}

# Input and output stages in the right-hand corners
set right_w 0.0
foreach inst [list $in_stage $out_stage] {
  if {$inst ne ""} {
    set right_w [expr {max($right_w, [width_of $inst])}]
  }
}
set right_x [snap_down [expr {$core_ux - $margin - $right_w}] $step_x]
if {$in_stage ne ""} {
  place_block $in_stage $right_x \
    [snap_down [expr {$core_uy - $margin - [height_of $in_stage]}] $step_y] R0
}
if {$out_stage ne ""} {
  place_block $out_stage $right_x $y0 R0
}
if {$in_stage ne "" && $out_stage ne ""} {
  if {$core_uy - $margin - [height_of $in_stage] < $y0 + [height_of $out_stage] + $step_y} {
    error "input and output stages overlap at the right of the core"
  }
}

# Other blocks in a column beside the slices, centred on the channel
set column_x [snap_up [expr {$slices_ux + $gap}] $step_x]
set stack 0.0
foreach entry $others {
  set stack [expr {$stack + [height_of [lindex $entry 1]] + $step_y}]
}
set y [snap_down [expr {$y0 + $slice_h + ($channel - $stack) / 2.0}] $step_y]
foreach entry $others {
  set inst [lindex $entry 1]
  if {$column_x + [width_of $inst] > $right_x - $step_x} {
    error "[$inst getName] does not fit between the slices and the right-hand stages"
  }
  place_block $inst $column_x $y R0
  set y [snap_up [expr {$y + [height_of $inst] + $step_y}] $step_y]
}
