# ============================================================================
# pnr_io_latency.tcl : port clock latency from the unit's clock tree
# ============================================================================

# The neighbouring units sit on the same clock tree of the block, so their
# registers see about the mean insertion delay of this unit's registers. The
# mean at the slow corner becomes the source latency of the port clock for
# setup, and the mean at the fast corner the one for hold. Up to 4,000 clock pins are
# sampled evenly.

set clock_pins [all_registers -clock_pins]
set count [llength $clock_pins]
set step [expr {max(1, $count / 4000)}]
set late 0.0
set early 0.0
set samples 0
for {set index 0} {$index < $count} {incr index $step} {
  set pin [lindex $clock_pins $index]
  set late [expr {$late + [get_property $pin arrival_max_rise]}]
  set early [expr {$early + [get_property $pin arrival_min_rise]}]
  incr samples
}
set late [format %.1f [expr {$late / $samples}]]
set early [format %.1f [expr {$early / $samples}]]

puts "port clock latency: $early ps early, $late ps late, from $samples of $count clock pins"
set_clock_latency -source -max $late [get_clocks clk_io]
set_clock_latency -source -min $early [get_clocks clk_io]
