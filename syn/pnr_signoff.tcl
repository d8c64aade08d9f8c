# ============================================================================
# pnr_signoff.tcl : sign-off figures of a routed unit
# ============================================================================
# Runs after the final report, on the routed design with extracted
# parasitics, and writes one figure a line for syn/pnr_report.py.

set out [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]
set slow [sta::find_corner WC]
set fast [sta::find_corner BC]

proc ps {seconds} {
  return [sta::format_time $seconds 1]
}

# ----------------------------------------------------------------------------
# Timing at each corner
# ----------------------------------------------------------------------------
puts $out "setup_ws_slow_ps  [ps [sta::worst_slack_scene $slow max]]"
puts $out "setup_tns_slow_ps [ps [sta::total_negative_slack_scene_cmd $slow max]]"
puts $out "hold_ws_fast_ps   [ps [sta::worst_slack_scene $fast min]]"
puts $out "hold_tns_fast_ps  [ps [sta::total_negative_slack_scene_cmd $fast min]]"
puts $out "setup_ws_fast_ps  [ps [sta::worst_slack_scene $fast max]]"
puts $out "hold_ws_slow_ps   [ps [sta::worst_slack_scene $slow min]]"

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set nets 0
set unrouted 0
set wire_dbu 0
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  set wire [$net getWire]
  if {$wire eq "NULL"} {
    incr unrouted
  } else {
    incr wire_dbu [$wire getLength]
  }
}
puts $out "signal_nets       $nets"
puts $out "unrouted_nets     $unrouted"
puts $out "wire_length_um    [format %.0f [ord::dbu_to_microns $wire_dbu]]"

# Router violations within 2 um of a macro, the macro halo, are counted
# apart from the rest.
set halo [ord::microns_to_dbu 2.0]
set macro_boxes {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    set box [$inst getBBox]
    lappend macro_boxes [list [expr {[$box xMin] - $halo}] [expr {[$box yMin] - $halo}] \
                           [expr {[$box xMax] + $halo}] [expr {[$box yMax] + $halo}]]
  }
}
set drc_total 0
set drc_macro 0
set drc_file [open $::env(REPORTS_DIR)/5_route_drc.rpt]
while {[gets $drc_file line] >= 0} {
  if {![regexp {bbox = \(\s*([-0-9.]+),\s*([-0-9.]+)\s*\)} $line -> x y]} {
    continue
  }
  incr drc_total
  set x [ord::microns_to_dbu $x]
  set y [ord::microns_to_dbu $y]
  foreach box $macro_boxes {
    lassign $box x0 y0 x1 y1
    if {$x >= $x0 && $x <= $x1 && $y >= $y0 && $y <= $y1} {
      incr drc_macro
      break
    }
  }
}
close $drc_file
puts $out "drc_violations    $drc_total"
puts $out "drc_at_macros     $drc_macro"

# ----------------------------------------------------------------------------
# Area and cells
# ----------------------------------------------------------------------------
# Fill, tap and other cells without logic are left out of the counts.
set physical [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set die [$block getDieArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]
puts $out "core_area_um2     [format %.1f $core_area]"
puts $out "die_area_um2      [format %.1f $die_area]"
puts $out "cell_area_um2     [format %.1f $cell_area]"
puts $out "macro_area_um2    [format %.1f $macro_area]"
puts $out "utilization_pct   [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]"
puts $out "cells             $cells"
puts $out "macros            $macros"
close $out

# ----------------------------------------------------------------------------
# Power
# ----------------------------------------------------------------------------
# Default activity, slow corner
report_power -corner WC > $::env(REPORTS_DIR)/6_signoff_power.rpt
