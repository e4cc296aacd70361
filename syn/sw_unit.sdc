# ============================================================================
# sw_unit.sdc : clk constraints for one unit synthesized alone
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

set clk_period 12.5

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Unit ports get the chip ports' budget, which is pessimistic for the many
# unit ports that are driven or captured by flops next door.
set clk_in_max  [expr {0.30 * $clk_period}]
set clk_in_min  0.50
set clk_out_max [expr {0.30 * $clk_period}]
set clk_out_min 0.00

set clk_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay  -max $clk_in_max  -clock clk $clk_inputs
set_input_delay  -min $clk_in_min  -clock clk $clk_inputs
set_output_delay -max $clk_out_max -clock clk [all_outputs]
set_output_delay -min $clk_out_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# Untimed before placement, as in the chip constraints
set_false_path -from [get_ports rst_n]
