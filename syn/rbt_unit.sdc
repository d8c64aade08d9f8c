# ============================================================================
# rbt_unit.sdc : timing constraints of one unit synthesized alone
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 cell libraries.
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 40 [get_clocks clk]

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
# A unit port meets another unit inside the block. Each side is given 30% of
# the period, which is what a registered output and a short input cone need.
# The earliest input is a register of the neighbouring unit, which sits behind
# a clock tree of about the same depth as this one (some 40 ps at the fast
# corner in a small unit) and adds at least 20 ps from clock to output.
set input_min 60
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $unit_inputs
set_input_delay -min $input_min -clock clk $unit_inputs

# The synchronous reset leaves a register beside the block and fans out to
# every control register, so it keeps most of the period for its buffer tree.
set_input_delay -max [expr {0.10 * $clk_period}] -clock clk $reset_input
set_input_delay -min $input_min -clock clk $reset_input

# ----------------------------------------------------------------------------
# Output delays
# ----------------------------------------------------------------------------
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $unit_outputs
set_output_delay -min -10 -clock clk $unit_outputs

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
# is untimed until the layout script removes this exception ahead of the
# clock tree.
set_false_path -from $reset_input
