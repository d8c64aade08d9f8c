# ============================================================================
# rbt_top.sdc : timing constraints of the bridge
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
set data_inputs [get_ports {i_time_ns* i_rx_* i_txe_tready* i_txp_tready* i_axil_*}]
set reset_input [get_ports i_rst_n]
set data_outputs [get_ports {o_rx_tready* o_txe_* o_txp_* o_mm_hold* o_gate_state* o_axil_* o_irq}]

# ----------------------------------------------------------------------------
# Input delays
# ----------------------------------------------------------------------------
# MAC clients, the time unit and the bus master launch from their own
# registers in the same clock, with 30% of the period used outside.
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs

# The synchronous reset leaves a register beside the block and fans out to
# every control register, so it keeps most of the period for its buffer tree.
set_input_delay -max [expr {0.10 * $clk_period}] -clock clk $reset_input
set_input_delay -min 20 -clock clk $reset_input

# ----------------------------------------------------------------------------
# Output delays
# ----------------------------------------------------------------------------
# The receiving registers outside need 30% of the period for their own
# wiring and setup, and hold 10 ps after the edge.
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk $data_outputs
set_output_delay -min -10 -clock clk $data_outputs

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $reset_input]
set_load 4 $data_outputs

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The reset net has one driver and thousands of loads, and it gets its buffer
# tree only during placement. Before then its delay says nothing, so synthesis
# and the timing of its netlist leave the reset untimed.
set_false_path -from $reset_input
