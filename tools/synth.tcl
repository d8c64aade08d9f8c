# ============================================================================
# synth.tcl : full-size synthesis at the slow corner
# ============================================================================
# Words: -list F -sdc F -out DIR -threads N -libs {..} -lefs {..} -dont_use {..}
# and, for trials only, -memory_limit BITS.
# Liberty files are read in the order given, so the macros must come last.

array set opt {-threads 1 -lefs {} -dont_use {} -memory_limit {}}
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
      read_rtl -parameter $name=$value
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
read_rtl -top rbt_top
read_list $opt(-list)
link_design rbt_top
read_sdc $opt(-sdc)

# ----------------------------------------------------------------------------
# Build and report
# ----------------------------------------------------------------------------
# High effort builds the sums of the scheduler and meter loops as fast adders.
# At the default effort they came out as ripple chains, and the whole design
# missed the clock by about 170 ps in the layout estimate.
synthesize -effort high

file mkdir $opt(-out)
write_netlist $opt(-out)/rbt_top.v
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
