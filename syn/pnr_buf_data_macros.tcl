# ============================================================================
# pnr_buf_data_macros.tcl : data macro array of the buffer cell store
# ============================================================================

# The 32 data macros stand in eight columns of four, every macro in R0 so
# that its pin edge (the left edge, all pins on M4) faces a channel of
# standard cells of its own. No pin edge faces another macro or the die
# edge. A corridor across the middle of the array joins the channels, and
# holds the write data registers and the last stage of the read select.
# Bank b sits in column b / 4, so the four banks of one column differ only
# in the two low bank bits and their read data meet first in one channel.
# The macros are locked, so the flow's macro placer leaves them in place.

set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]

set site_width 0.054
set row_height 0.270

# ----------------------------------------------------------------------------
# Array shape
# ----------------------------------------------------------------------------
set array_rows   4
set edge_margin  4.0
set corridor_share 0.5

# ----------------------------------------------------------------------------
# Macros in bank order
# ----------------------------------------------------------------------------
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    if {![regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
      error "macro [$inst getName] is no data bank"
    }
    lappend macros [list $bank $inst]
  }
}
set macros [lsort -integer -index 0 $macros]
set count [llength $macros]
if {$count % $array_rows != 0} {
  error "$count macros do not fill $array_rows rows"
}
set array_columns [expr {$count / $array_rows}]

set master [[lindex $macros 0 1] getMaster]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]

# ----------------------------------------------------------------------------
# Channels and rows
# ----------------------------------------------------------------------------
# Every column has its channel on the left. The last column keeps a narrow
# margin on its right, which holds no pins.
set core_x0 [expr {double([$core xMin]) / $dbu}]
set core_y0 [expr {double([$core yMin]) / $dbu}]
set core_x1 [expr {double([$core xMax]) / $dbu}]
set core_y1 [expr {double([$core yMax]) / $dbu}]
set core_width  [expr {$core_x1 - $core_x0}]
set core_height [expr {$core_y1 - $core_y0}]

set channel [expr {($core_width - $edge_margin - $array_columns * $macro_width) / $array_columns}]
if {$channel < 10.0} {
  error [format "channels of %.1f um are too narrow for the macro pins" $channel]
}

# What height the macro rows leave goes half to the middle corridor and a
# quarter each above and below the array.
set spare [expr {$core_height - $array_rows * ($macro_height + $row_height)}]
if {$spare < 2.0 * $edge_margin} {
  error [format "the core is %.1f um short of the macro rows" [expr {2.0 * $edge_margin - $spare}]]
}
set corridor [expr {$corridor_share * $spare}]
set margin   [expr {(1.0 - $corridor_share) * $spare / 2.0}]

# Places go up to the next site and row. place_macro then moves each macro
# by less than a track pitch, so that its pins lie on the M4 tracks, and the
# macros of a half column keep a gap of one row to leave room for that.
proc snap_up {value origin step} {
  return [expr {$origin + $step * ceil(($value - $origin) / $step - 1e-6)}]
}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------
set row_y {}
set y [expr {$core_y0 + $margin}]
for {set row 0} {$row < $array_rows} {incr row} {
  if {$row == $array_rows / 2} {
    set y [expr {$y + $corridor}]
  }
  set y [snap_up $y $core_y0 $row_height]
  lappend row_y $y
  set y [expr {$y + $macro_height + $row_height}]
}

foreach entry $macros {
  lassign $entry bank inst
  set column [expr {$bank / $array_rows}]
  set x [expr {$core_x0 + $channel + $column * ($channel + $macro_width)}]
  set x [snap_up $x $core_x0 $site_width]
  set y [lindex $row_y [expr {$bank % $array_rows}]]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  $inst setPlacementStatus LOCKED
}

puts [format "data macros in %d columns of %d, channels %.1f um, corridor %.1f um" \
        $array_columns $array_rows $channel $corridor]
