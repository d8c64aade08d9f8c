# ============================================================================
# pnr_reset.tcl : times the reset once placement has buffered it
# ============================================================================

# The constraints leave the reset untimed before placement. Its buffer tree
# now stands, so the exception is dropped and the reset is timed, and
# repaired, with every other input from the clock tree on. A RAM wrapper
# laid out alone has no reset port, and so no exception to drop.
set reset_port [get_ports -quiet i_rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
