# ============================================================================
# pnr_buf_data_pins.tcl : slot handshake pins of the buffer cell store
# ============================================================================

# The requests and grants of both slot arbiters pass through the store in one
# cycle, on the feedthrough budget of the constraints. Their pins are kept
# together on the left edge beside the middle corridor, so that no grant
# wire crosses the die from the arbiter to its pin. The clock pin sits at
# the same place, where the corridor carries the trunk of the clock tree to
# every channel.

set block [ord::get_db_block]
set die   [$block getDieArea]
set dbu   [$block getDbUnitsPerMicron]

set middle [expr {double([$die yMin] + [$die yMax]) / 2.0 / $dbu}]
set span   20.0

set handshake {}
foreach pattern {i_wr_req* i_wr_urgent* o_wr_grant* i_rd_req* i_rd_urgent* i_rd_first* o_rd_grant*} {
  foreach port [get_ports $pattern] {
    lappend handshake [get_full_name $port]
  }
}

set_io_pin_constraint -pin_names $handshake \
  -region [format "left:%.1f-%.1f" [expr {$middle - $span}] [expr {$middle + $span}]]
set_io_pin_constraint -pin_names {i_clk} \
  -region [format "left:%.1f-%.1f" [expr {$middle - 1.0}] [expr {$middle + 1.0}]]
