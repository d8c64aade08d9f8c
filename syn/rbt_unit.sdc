# ============================================================================
# rbt_unit.sdc : timing constraints of one unit synthesized alone
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports i_clk]

# The ports are timed against a virtual copy of the clock, which stands for
# the registers of the neighbouring units. After the clock tree is built, the
# layout moves the port delays to count from the clock pin of a register of
# this unit with about the mean tree delay, so that a port path sees the same
# clock delay at both ends, at each corner.
create_clock -name clk_io -period $clk_period

# Setup allows 40 ps for jitter and skew. Hold compares launch and capture on
# one clock edge, where jitter cancels, so it keeps 20 ps for the skew that
# extraction can add to the routed clock tree.
set_clock_uncertainty -setup 40 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set reset_input [get_ports i_rst_n]
set unit_inputs [all_inputs]
foreach port [list [get_ports i_clk] $reset_input] {
  set unit_inputs [lsearch -all -inline -not -exact $unit_inputs $port]
}
set unit_outputs [all_outputs]

# ----------------------------------------------------------------------------
# Input delays
# ----------------------------------------------------------------------------
# A unit port meets another unit inside the block, so the output cone of one
# unit and the input cone of the other share one period. The input cone is
# given half of it and the output cone the rest, and both ends agree that a
# port changes no earlier than 20 ps after the clock edge.
set input_budget [expr {0.50 * $clk_period}]
set port_min     20
set_input_delay -max [expr {$clk_period - $input_budget}] -clock clk_io $unit_inputs
set_input_delay -min $port_min -clock clk_io $unit_inputs

# The synchronous reset leaves a register beside the block and fans out to
# every control register, so it keeps most of the period for its buffer tree.
set_input_delay -max [expr {0.10 * $clk_period}] -clock clk_io $reset_input
set_input_delay -min $port_min -clock clk_io $reset_input

# ----------------------------------------------------------------------------
# Output delays
# ----------------------------------------------------------------------------
# The receiving unit keeps its input budget of the period, and its registers
# see the output change no earlier than the agreed minimum.
set_output_delay -max $input_budget -clock clk_io $unit_outputs
set_output_delay -min [expr {-$port_min}] -clock clk_io $unit_outputs

# ----------------------------------------------------------------------------
# Feedthrough paths
# ----------------------------------------------------------------------------
# A path from an input to an output passes through this unit between two
# others, so no split of the period between two ends covers it. It keeps 40%
# of the period inside the unit on top of both port delays, and the path as a
# whole is timed by the full-size synthesis of the block.
set feedthrough_budget [expr {0.40 * $clk_period}]
set_max_delay [expr {$clk_period + $feedthrough_budget}] -from $unit_inputs -to $unit_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $unit_inputs $reset_input]
set_load 4 $unit_outputs

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The reset net has one driver and thousands of loads, and it gets its buffer
# tree only during placement. Before then its delay says nothing, so the reset
# is untimed until the layout removes this exception ahead of the clock tree.
set_false_path -from $reset_input
