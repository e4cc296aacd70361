# ============================================================================
# report.tcl : figures of a routed run for the layout check
# ============================================================================

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fill, decap and tap cells count neither as cells nor as area.
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}

set cells  0
set macros 0
set area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[dict exists $physical_only [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

set die [$block getDieArea]
set die_width  [expr {double([$die dx]) / $dbu}]
set die_height [expr {double([$die dy]) / $dbu}]

# ----------------------------------------------------------------------------
# Unrouted nets
# ----------------------------------------------------------------------------

set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# ----------------------------------------------------------------------------
# Power grid
# ----------------------------------------------------------------------------

# Every shape of each supply, the macro pins among them, must be joined.
set grid_faults 0
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net}]} {
    incr grid_faults
  }
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

set report [open [file join $::env(REPORTS_DIR) layout.rpt] w]
puts $report [format "%-16s %s" design $::env(DESIGN_NAME)]
puts $report [format "%-16s %d" cells $cells]
puts $report [format "%-16s %d" macros $macros]
puts $report [format "%-16s %.1f" area_um2 $area]
puts $report [format "%-16s %.1f" die_width_um $die_width]
puts $report [format "%-16s %.1f" die_height_um $die_height]
puts $report [format "%-16s %d" unrouted_nets $unrouted]
puts $report [format "%-16s %d" grid_faults $grid_faults]
foreach corner $::env(CORNERS) {
  puts $report [format "%-16s %.3f" setup_$corner [worst_slack -max -corner $corner]]
  puts $report [format "%-16s %.3f" hold_$corner [worst_slack -min -corner $corner]]
}
close $report

# Worst paths of each corner for the reader
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 \
      -format full_clock_expanded \
      > [file join $::env(REPORTS_DIR) paths_${check}_$corner.rpt]
  }
}

# Handshake data buses between clk and tck, where the run has both clocks
if {[llength [get_clocks -quiet tck]] > 0} {
  foreach corner $::env(CORNERS) {
    foreach {from to} {tck clk clk tck} {
      report_checks -path_delay max -from [get_clocks $from] -to [get_clocks $to] \
        -scenes $corner -group_path_count 5 -format full_clock_expanded \
        > [file join $::env(REPORTS_DIR) paths_${from}_to_${to}_$corner.rpt]
    }
  }
}
