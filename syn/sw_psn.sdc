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
}

# ----------------------------------------------------------------------------
# Clock crossings
# ----------------------------------------------------------------------------

# The TAP side lies under u_tap_cfg in the chip and at the top of its own
# unit run. A pattern that matches no register stops the read, so that a
# renamed register cannot leave its crossing timed as a synchronous path.
proc sw_tap_cells {patterns} {
  set cells {}
  foreach pattern $patterns {
    set found [get_cells -quiet [list $pattern u_tap_cfg/$pattern]]
    if {[llength $found] == 0} {
      error "sw_psn.sdc: no TAP register matches $pattern"
    }
    set cells [concat $cells $found]
  }
  return $cells
}

if {$has_tck} {
  set request_sync [sw_tap_cells {u_xfer/u_sync_tap/*}]
  set ack_sync     [sw_tap_cells {u_sync_clk/*}]
  set request_bus  [sw_tap_cells {xfer_write* xfer_addr* xfer_data*}]
  set command_regs [sw_tap_cells {u_xfer/cfg_req*}]
  set result_bus   [sw_tap_cells {u_xfer/result_err* u_xfer/result_data* u_xfer/result_crc*}]
  set mailbox_regs [sw_tap_cells {g_mailbox*/hold_error* g_mailbox*/hold_addr* \
                                  g_mailbox*/hold_data*}]

  # The request, alive, acknowledge and idle bits cross only into the first
  # flops of the synchronizer wrappers, which resolve a metastable sample.
  set_false_path -from [get_clocks tck] -to $request_sync
  set_false_path -from [get_clocks clk] -to $ack_sync

  # The handshake data buses pass no synchronizer. Each bus is loaded at the
  # edge that raises its request or acknowledge, and the far side samples it
  # no sooner than two periods of its own clock later. A bound of one clk
  # period leaves the synchronizer at least one period to resolve. The clock
  # trees of the two domains are unrelated, so their latency is left out.
  set_max_delay -ignore_clock_latency $clk_period -from $request_bus -to $command_regs
  set_max_delay -ignore_clock_latency $clk_period -from $result_bus -to $mailbox_regs

  # Both buses hold still from the load until the far side has taken them,
  # so there is no hold check across the crossing.
  set_false_path -hold -from $request_bus -to $command_regs
  set_false_path -hold -from $result_bus -to $mailbox_regs

  # Two resets cross the domains asynchronously. rst_n sets the tck flag
  # rst_pending at any time, and the TAP reads the flag only through
  # u_sync_clk. tap_alive resets the clk release synchronizer
  # u_ready_rst_sync, which retimes its own release. Recovery and removal at
  # either flop have no fixed phase to the other clock, so both are cut. The
  # clk reset into u_ready_rst_sync stays timed.
  set rst_flag   [sw_tap_cells {rst_pending*}]
  set ready_sync [sw_tap_cells {u_xfer/u_ready_rst_sync/*}]

  set_false_path -from [get_clocks clk] -to $rst_flag
  set_false_path -from [get_clocks tck] -to $ready_sync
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
