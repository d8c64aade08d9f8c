# ============================================================================
# pnr_port_clock.tcl : port delays from a register of the built clock tree
# ============================================================================

# The neighbouring units sit on the same clock tree of the block, so their
# registers see about the mean insertion delay of this unit's registers. The
# port delays, given against the virtual clock clk_io, are moved to count
# from the clock pin of the register whose arrival at the slow corner lies
# nearest that mean. The arrival at that pin then follows each corner.

# ----------------------------------------------------------------------------
# Reference register
# ----------------------------------------------------------------------------
# Up to 4,000 flip-flop clock pins (CLK, not the macro clocks) are sampled
# evenly. Names with brackets or
# wildcards are passed over, so that the pin can be found by its name again.
set candidates {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    lappend candidates $pin
  }
}
set count [llength $candidates]

# A module without registers (rbt_top_join) has no clock tree, so its port
# delays stay on the virtual clock.
if {$count == 0} {
  puts "no register clock pins, port delays kept on clk_io"
  return
}
set step [expr {max(1, $count / 4000)}]
set sampled {}
set total 0.0
for {set index 0} {$index < $count} {incr index $step} {
  set pin [lindex $candidates $index]
  set arrival [get_property $pin arrival_max_rise]
  lappend sampled [list $pin $arrival]
  set total [expr {$total + $arrival}]
}
set mean [expr {$total / [llength $sampled]}]

set reference ""
set best 0.0
foreach entry $sampled {
  lassign $entry pin arrival
  set name [get_full_name $pin]
  if {[regexp {[][*?\\]} $name]} {
    continue
  }
  set distance [expr {abs($arrival - $mean)}]
  if {$reference eq "" || $distance < $best} {
    set reference $name
    set best $distance
  }
}
# Where every sampled name has brackets, every pin is searched, and a name
# with brackets is taken if it finds its own pin again. A small unit (an
# arbiter of four registers) has only bus bits.
if {$reference eq ""} {
  foreach pin $candidates {
    set name [get_full_name $pin]
    set found [get_pins -quiet $name]
    if {[llength $found] != 1 || [get_full_name [lindex $found 0]] ne $name} {
      continue
    }
    set distance [expr {abs([get_property $pin arrival_max_rise] - $mean)}]
    if {$reference eq "" || $distance < $best} {
      set reference $name
      set best $distance
    }
  }
}
if {$reference eq ""} {
  error "no register clock pin to count the port delays from"
}
puts [format "port delays from %s, %.1f ps against a mean of %.1f ps over %d pins" \
        $reference [get_property [get_pins $reference] arrival_max_rise] $mean [llength $sampled]]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
# The delays are read back from the constraints as they stand and given
# again with the reference pin.
set sdc_file $::env(OBJECTS_DIR)/port_delays.sdc
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file]
set commands {}
set io_clock {-clock [get_clocks {clk_io}]}
set pin_clock "-clock \[get_clocks {clk}\] -reference_pin \[get_pins {$reference}\]"
while {[gets $handle line] >= 0} {
  if {[regexp {^set_(input|output)_delay } $line] && [string first $io_clock $line] >= 0} {
    lappend commands [string map [list $io_clock $pin_clock] $line]
  }
}
close $handle
if {[llength $commands] == 0} {
  error "no port delays against clk_io"
}

unset_input_delay -clock [get_clocks clk_io] [all_inputs]
unset_output_delay -clock [get_clocks clk_io] [all_outputs]
foreach command $commands {
  eval $command
}
puts "[llength $commands] port delays moved to the reference pin"
