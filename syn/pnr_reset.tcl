# ============================================================================
# pnr_reset.tcl : times the reset once placement has buffered it
# ============================================================================

# The constraints leave the reset untimed before placement. Its buffer tree
# now stands, so the exception is dropped and the reset is timed, and
# repaired, with every other input from the clock tree on.
unset_path_exceptions -from [get_ports i_rst_n]
