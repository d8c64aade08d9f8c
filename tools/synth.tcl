# ============================================================================
# synth.tcl : full-size synthesis at the slow corner
# ============================================================================
# Words: -list F -sdc F -out DIR -threads N -libs {..} -lefs {..} -dont_use {..}
# -units {..}, -top NAME, -params {NAME=VALUE ..}, -stages DIR and, for trials
# only, -memory_limit BITS.
# Liberty files are read in the order given, so the macros must come last.

array set opt {-threads 1 -lefs {} -dont_use {} -memory_limit {} -units {} -path_scan 20000 -top rbt_top
               -stages {} -params {}}
array set opt $argv
foreach key {-list -sdc -out -libs} {
  if {![info exists opt($key)]} {
    error "synth.tcl needs $key"
  }
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
# Reads a Verilator-style list: -G parameters, nested -F lists relative to
# their own folder, +incdir+ and sources.
proc read_list {path} {
  set folder [file dirname [file normalize $path]]
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle

  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {[regexp {^-G([^=]+)=(.*)$} $word -> name value]} {
      # A unit alone keeps its own defaults, which are those of the full build.
      if {$::opt(-top) eq "rbt_top"} {
        read_rtl -parameter $name=$value
      }
    } elseif {$word eq "-F" || $word eq "-f"} {
      set nested [lindex $words $index]
      incr index
      if {$word eq "-F"} {
        set nested [file join $folder $nested]
      }
      read_list $nested
    } elseif {[regexp {^\+incdir\+(.*)$} $word -> dir]} {
      read_rtl -include [file join $folder $dir]
    } else {
      read_rtl [file join $folder $word]
    }
  }
}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count $opt(-threads)
foreach lib $opt(-libs) {
  read_liberty $lib
}
foreach lef $opt(-lefs) {
  read_lef $lef
}
if {[llength $opt(-dont_use)]} {
  set_dont_use -quiet $opt(-dont_use)
}

set_design_rules -same_polarity
if {$opt(-memory_limit) ne ""} {
  set_memory_limit $opt(-memory_limit)
}
# Unit borders stay, so that layout can take the units one at a time and the
# report below can count cells by unit.
if {[llength $opt(-units)]} {
  set_keep_hierarchy -in_place $opt(-units)
}

# Parameters of a unit laid out at one of its instance settings
read_rtl -top $opt(-top)
foreach parameter $opt(-params) {
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=\S+$} $parameter]} {
    error "synth.tcl: -params takes NAME=VALUE words, not '$parameter'"
  }
  read_rtl -parameter $parameter
}
read_list $opt(-list)
link_design $opt(-top)
read_sdc $opt(-sdc)

# ----------------------------------------------------------------------------
# Build and report
# ----------------------------------------------------------------------------
# High effort builds the sums of the scheduler and meter loops as fast adders.
# At the default effort they came out as ripple chains, and the whole design
# missed the clock by about 170 ps in the layout estimate.
# The inner stages guide the equivalence check and leave the netlist alone.
set build_options {-effort high}
if {$opt(-stages) ne ""} {
  lappend build_options -stages $opt(-stages)
}
synthesize {*}$build_options

file mkdir $opt(-out)
write_netlist $opt(-out)/$opt(-top).v
report_results
report_estimate -path_count 4
report_memories
report_cell_usage
report_checks -path_count 20 -format full
report_check_types -max_slew -max_capacitance -max_fanout -violators

set summary [open $opt(-out)/summary.txt w]
puts $summary "setup_slack_ps [worst_slack -max]"
puts $summary "setup_tns_ps [total_negative_slack -max]"
close $summary

# ----------------------------------------------------------------------------
# Unit report
# ----------------------------------------------------------------------------
# Cells and registers by unit, the largest register groups and the worst
# paths, in units.txt. A unit is the first u_ instance on the path of a cell.
proc unit_of {name} {
  foreach part [split $name "./"] {
    if {[string match u_* $part]} {
      return $part
    }
  }
  return rbt_top
}

# Bits, rows and generate copies of one variable form one group.
proc group_of {name} {
  regsub {\$_[A-Za-z0-9_]*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  return $name
}

# The cell of a pin, or the port itself
proc owner_of {pin} {
  set slash [string last / $pin]
  if {$slash < 0} {
    return $pin
  }
  return [string range $pin 0 [expr {$slash - 1}]]
}

set registers [dict create]
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    dict set registers [get_full_name $cell] 1
  }
}

set unit_cells [dict create]
set unit_regs [dict create]
set groups [dict create]
foreach cell [get_cells *] {
  set name [get_full_name $cell]
  set unit [unit_of $name]
  dict incr unit_cells $unit
  if {[dict exists $registers $name]} {
    dict incr unit_regs $unit
    dict incr groups [group_of $name]
  }
}

set ends_file $opt(-out)/endpoints.txt
report_checks -path_count $opt(-path_scan) -format end > $ends_file

# One line per pair of start and end groups, worst first
set worst_unit [dict create]
set paths {}
set seen [dict create]
set handle [open $ends_file]
while {[gets $handle line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  set end_unit [unit_of $end]
  if {![dict exists $worst_unit $end_unit]} {
    dict set worst_unit $end_unit $slack
  }
  set end_group [group_of [owner_of $end]]
  set start_group [group_of [owner_of $start]]
  set key "$start_group $end_group"
  if {![dict exists $seen $key] && [llength $paths] < 20} {
    dict set seen $key 1
    lappend paths [list $slack [unit_of $start] $start_group $end_unit $end_group]
  }
}
close $handle

set report [open $opt(-out)/units.txt w]
puts $report [format "%-12s %10s %10s %12s" unit cells registers setup_ps]
set total_cells 0
set total_regs 0
foreach unit [lsort [dict keys $unit_cells]] {
  set cells [dict get $unit_cells $unit]
  set regs [expr {[dict exists $unit_regs $unit] ? [dict get $unit_regs $unit] : 0}]
  set slack "-"
  if {[dict exists $worst_unit $unit]} {
    set slack [format %.1f [dict get $worst_unit $unit]]
  }
  incr total_cells $cells
  incr total_regs $regs
  puts $report [format "%-12s %10d %10d %12s" $unit $cells $regs $slack]
}
puts $report [format "%-12s %10d %10d %12.1f" total $total_cells $total_regs [worst_slack -max]]
puts $report ""
puts $report "largest register groups"
set ranked [lsort -integer -decreasing -stride 2 -index 1 $groups]
foreach {group bits} [lrange $ranked 0 19] {
  puts $report [format "%8d  %s" $bits $group]
}
puts $report ""
puts $report "worst paths, one per start and end group"
foreach path $paths {
  lassign $path slack start_unit start_group end_unit end_group
  puts $report [format "%10.1f  %-10s -> %-10s  %s -> %s" $slack $start_unit $end_unit \
                  $start_group $end_group]
}
close $report
