# ============================================================================
# sta_hold.tcl : hold timing of the netlist at the fast corner
# ============================================================================
# Clocks are ideal, as before clock tree synthesis.

foreach lib $::env(HOLD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design rbt_top
read_sdc $::env(SDC)

set out $::env(OUT)
report_checks -path_delay min -group_path_count 20 -format full > $out/hold_paths.rpt
report_checks -path_delay max -group_path_count 20 -format full > $out/setup_paths_fast.rpt

set summary [open $out/summary.txt a]
puts $summary "hold_slack_ps [sta::format_time [sta::worst_slack_cmd min] 1]"
puts $summary "cells [llength [get_cells -hierarchical -filter {is_hierarchical == 0} *]]"
close $summary
exit
