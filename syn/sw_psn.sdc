# ============================================================================
# sw_psn.sdc : timing constraints for both builds and their units
# ============================================================================

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------

set clk_period 12.5
set tck_period 50.0

create_clock -name clk -period $clk_period [get_ports clk]

# A unit without the TAP side has no tck port.
set has_tck [expr {[llength [get_ports -quiet tck]] > 0}]

if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports tck]

  # The TAP meets the main clock only through the synchronizer wrappers and
  # the configuration handshake, so no path between the two clocks is timed.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks tck]
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set clk_in_max  [expr {0.30 * $clk_period}]
set clk_in_min  0.50
set clk_out_max [expr {0.30 * $clk_period}]
set clk_out_min 0.00
set tck_in_max  [expr {0.30 * $tck_period}]
set tck_in_min  2.00
set tck_out_max [expr {0.30 * $tck_period}]
set tck_out_min 0.00

set tap_inputs  [get_ports -quiet {tms tdi trst_n}]
set tap_outputs [get_ports -quiet {tdo tdo_en}]
set clk_inputs  [delete_from_list [all_inputs] \
                   [concat [get_ports -quiet {clk tck}] $tap_inputs]]
set clk_outputs [delete_from_list [all_outputs] $tap_outputs]

set_input_delay  -max $clk_in_max  -clock clk $clk_inputs
set_input_delay  -min $clk_in_min  -clock clk $clk_inputs
set_output_delay -max $clk_out_max -clock clk $clk_outputs
set_output_delay -min $clk_out_min -clock clk $clk_outputs

if {$has_tck} {
  set_input_delay  -max $tck_in_max  -clock tck $tap_inputs
  set_input_delay  -min $tck_in_min  -clock tck $tap_inputs
  set_output_delay -max $tck_out_max -clock tck $tap_outputs
  set_output_delay -min $tck_out_min -clock tck $tap_outputs
}

# ----------------------------------------------------------------------------
# Resets
# ----------------------------------------------------------------------------

# In the chip the reset ports reach only the asynchronous inputs of their
# release synchronizers. Assertion is asynchronous by design and the
# synchronizer retimes the release, so no path from the ports is timed. A unit
# run sets SYNC_RESET_PORTS to 1, because its reset ports carry the
# synchronizer outputs and are timed like any other input of their clock.
if {![info exists ::env(SYNC_RESET_PORTS)] || $::env(SYNC_RESET_PORTS) != 1} {
  set_false_path -from [get_ports -quiet {rst_n trst_n}]
}

# The synchronized resets reach every other flop of their domain, and their
# recovery and removal checks are real paths. They stay untimed until
# placement, because the nets have no buffer tree before then and one
# unbuffered net would set the worst slack of the design. The layout sets
# TIME_RESETS to 1 for the steps from placement on.
if {![info exists ::env(TIME_RESETS)] || $::env(TIME_RESETS) != 1} {
  set_false_path -to [all_registers -async_pins]
}
