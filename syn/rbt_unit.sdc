# ============================================================================
# rbt_unit.sdc : timing constraints of one unit synthesized alone
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 40 [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# A unit port meets another unit inside the block. Each side is given 30% of
# the period, which is what a registered output and a short input cone need.
set unit_inputs [lsearch -all -inline -not -exact [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {0.30 * $clk_period}] -clock clk $unit_inputs
set_input_delay -min 20 -clock clk $unit_inputs
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min -10 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 4 [all_outputs]
