# ============================================================================
# synth.tcl : gatesyn synthesis of one build
# ============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------

array set opt {
  -top             ""
  -list            ""
  -sdc             ""
  -lib             ""
  -lef             {}
  -macro_dir       ""
  -dont_use        {}
  -tie_high        {}
  -tie_low         {}
  -resets          {}
  -threads         1
  -memory_max_bits 4096
  -stages          ""
  -out             ""
}
foreach {key value} $argv {
  if {![info exists opt($key)]} {
    error "synth.tcl: unknown option $key"
  }
  if {$key eq "-lef"} {
    lappend opt(-lef) $value
  } else {
    set opt($key) $value
  }
}

foreach key {-top -list -sdc -lib -out} {
  if {$opt($key) eq ""} {
    error "synth.tcl: $key is required"
  }
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

# Reads +incdir+, -f and source lines, with # and // comments.
proc read_file_list {path includes_var sources_var} {
  upvar $includes_var includes
  upvar $sources_var sources
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    set line [string trim $line]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend includes $dir
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested includes sources
    } elseif {[string index $line 0] in {- +}} {
      error "synth.tcl: $path: option not handled: $line"
    } else {
      lappend sources $line
    }
  }
}

set includes {}
set sources {}
read_file_list $opt(-list) includes sources

# SRAM macros named in the sources need their own Liberty and LEF views.
set macros {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  foreach name [regexp -all -inline {RM_IHPSG13_\w+} $text] {
    if {$name ni $macros} {
      lappend macros $name
    }
  }
}

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

set_thread_count $opt(-threads)

read_liberty $opt(-lib)
foreach macro $macros {
  set views [glob -nocomplain [file join $opt(-macro_dir) lib ${macro}_slow_*.lib]]
  if {[llength $views] != 1} {
    error "synth.tcl: no single slow Liberty view for macro $macro"
  }
  read_liberty [lindex $views 0]
  lappend opt(-lef) [file join $opt(-macro_dir) lef ${macro}.lef]
}
read_lef {*}$opt(-lef)

if {[llength $opt(-dont_use)] > 0} {
  set_dont_use $opt(-dont_use)
}
if {[llength $opt(-tie_high)] == 2 && [llength $opt(-tie_low)] == 2} {
  set_tie_cells -high $opt(-tie_high) -low $opt(-tie_low)
}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

# The RAM wrappers place SRAM macros for arrays above the flop limit only
# under SW_SRAM_MACROS, which lint and the elaboration check leave unset.
set read_options [list -top $opt(-top) -define SW_SRAM_MACROS]
foreach dir $includes {
  lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources

# Arrays above the limit must reach synthesis as SRAM macros.
set_memory_limit $opt(-memory_max_bits)

# Units keep their own module in the report, while logic is still optimised
# across their borders.
set_keep_hierarchy -all -across

# Registers hold the source value, never its complement, so the netlist can be
# proved against the RTL.
set_design_rules -same_polarity

if {[llength $opt(-resets)] > 0} {
  set_reset_inputs $opt(-resets)
}

read_sdc $opt(-sdc)

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------

file mkdir $opt(-out)
set out $opt(-out)

# The stages guide the equivalence checker and leave the netlist unchanged.
if {$opt(-stages) eq ""} {
  synthesize
} else {
  synthesize -stages $opt(-stages)
}

write_netlist [file join $out $opt(-top).v]
report_results > [file join $out results.rpt]
report_cell_usage > [file join $out cells.rpt]
report_estimate > [file join $out estimate.rpt]

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Worst setup slack of a clock from its path report, or none where the top
# lacks the clock or the report has no slack.
proc clock_slack {out clock name args} {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    return none
  }
  set path_file [file join $out $name]
  report_checks -to [get_clocks $clock] {*}$args -format full > $path_file
  if {[regexp {(-?[0-9.]+)\s+slack} [read_text $path_file] -> slack]} {
    return $slack
  }
  return none
}

# Ten worst endpoints per clock, worst first, from paths captured by that
# clock. A unit synthesized as its own top can lack tck. The same worst path
# is then timed with the load of the pins alone, because the wire estimate
# is taken from the area of the whole top, and the two bound the wires that
# layout will give.
set clock_slack {}
set clock_slack_pins {}
foreach clock {clk tck} {
  lappend clock_slack $clock [clock_slack $out $clock paths_$clock.rpt -group_count 10]
  lappend clock_slack_pins $clock [clock_slack $out $clock paths_${clock}_no_wires.rpt -no_wires]
}

# Every endpoint that misses its clock, one line each, and their count and
# worst slack per instance under the top. Generate indices are dropped, so
# the 48 nodes share one line.
set failing {}
foreach clock {clk tck} {
  if {[llength [get_clocks -quiet $clock]] == 0} {
    continue
  }
  set fail_file [file join $out failing_$clock.rpt]
  report_checks -to [get_clocks $clock] -group_count 10000000 -slack_max 0 \
    -format end > $fail_file
  foreach line [split [read_text $fail_file] "\n"] {
    if {[string trim $line] in {"" "no path is found"}} {
      continue
    }
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint slack]} {
      error "synth.tcl: $fail_file: line not understood: $line"
    }
    set parts [split $endpoint /]
    if {[llength $parts] > 2} {
      regsub -all {\[[0-9]+\]} [lindex $parts 0] {} owner
    } elseif {[llength $parts] == 2} {
      set owner "$opt(-top) glue"
    } else {
      set owner "ports"
    }
    set key [list $clock $owner]
    if {![dict exists $failing $key]} {
      dict set failing $key [list 0 $slack]
    }
    lassign [dict get $failing $key] count worst
    dict set failing $key [list [incr count] [expr {min($worst, $slack)}]]
  }
}

# ----------------------------------------------------------------------------
# Short report
# ----------------------------------------------------------------------------

set results [read_text [file join $out results.rpt]]
foreach key {cells registers area} {
  if {![regexp -line "^$key\\s+(\\S+)" $results -> result($key)]} {
    error "synth.tcl: results.rpt has no $key line"
  }
}

# Cells by unit, from the per-module sections of the cell usage. A module's
# total adds its own cells to those of every instance below it.
set own_cells [dict create]
set children [dict create]
set module ""
foreach line [split [read_text [file join $out cells.rpt]] "\n"] {
  if {[regexp {^=== (\S+) ===$} $line -> name]} {
    set module $name
    dict set own_cells $module 0
    dict set children $module {}
  } elseif {$module eq ""} {
    continue
  } elseif {[regexp {^\s+([0-9]+)\s+[0-9.]+\s+cells$} $line -> count]} {
    dict set own_cells $module $count
  } elseif {[regexp {^\s+([0-9]+)\s+-\s{3}(\S+)$} $line -> count child]} {
    dict lappend children $module $child $count
  } elseif {[regexp {^\s+Chip area} $line]} {
    set module ""
  }
}
if {![dict exists $own_cells $opt(-top)]} {
  error "synth.tcl: cells.rpt has no section for $opt(-top)"
}

proc total_cells {module} {
  upvar #0 own_cells own_cells children children
  set total [dict get $own_cells $module]
  foreach {child count} [dict get $children $module] {
    if {![dict exists $own_cells $child]} {
      error "synth.tcl: cells.rpt has no section for $child"
    }
    incr total [expr {$count * [total_cells $child]}]
  }
  return $total
}

# Parameter variants of one module count as one unit.
set unit_cells [dict create]
set unit_count [dict create]
foreach {child count} [dict get $children $opt(-top)] {
  regsub {(__[0-9a-f]+)?(\$[0-9]+)?$} $child {} unit
  dict incr unit_cells $unit [expr {$count * [total_cells $child]}]
  dict incr unit_count $unit $count
}
dict set unit_cells "$opt(-top) glue" [dict get $own_cells $opt(-top)]
dict set unit_count "$opt(-top) glue" 1
if {[total_cells $opt(-top)] != $result(cells)} {
  error "synth.tcl: units add up to [total_cells $opt(-top)] cells,\
    results.rpt counts $result(cells)"
}

set macro_count 0
foreach line [split [read_text [file join $out cells.rpt]] "\n"] {
  if {[regexp {^=== design hierarchy ===$} $line]} {
    set in_total 1
  }
  if {[info exists in_total] && [regexp {^\s+([0-9]+)\s+[0-9.]+\s+RM_IHPSG13_} $line -> count]} {
    incr macro_count $count
  }
}

set report [open [file join $out summary.rpt] w]
puts $report [format "%-36s %s" "top" $opt(-top)]
puts $report [format "%-36s %s" "file list" $opt(-list)]
puts $report [format "%-36s %s" "constraints" $opt(-sdc)]
puts $report [format "%-36s %s" "liberty" [file tail $opt(-lib)]]
puts $report [format "%-36s %s" "cells" $result(cells)]
puts $report [format "%-36s %s" "flops" $result(registers)]
puts $report [format "%-36s %s" "macros" $macro_count]
puts $report [format "%-36s %s" "area (um2)" $result(area)]
foreach {clock slack} $clock_slack_pins {
  puts $report [format "%-36s %s" "worst setup slack $clock, no wires" $slack]
}
foreach {clock slack} $clock_slack {
  puts $report [format "%-36s %s" "worst setup slack $clock, ideal clock" $slack]
}
puts $report ""
puts $report [format "%-36s %9s %9s" "unit" "instances" "cells"]
foreach unit [lsort [dict keys $unit_cells]] {
  puts $report [format "%-36s %9s %9s" $unit [dict get $unit_count $unit] \
    [dict get $unit_cells $unit]]
}
puts $report ""
puts $report [format "%-36s %9s %9s" "failing endpoints" "count" "worst"]
if {[dict size $failing] == 0} {
  puts $report [format "%-36s %9s %9s" "none" 0 -]
}
foreach key [lsort [dict keys $failing]] {
  lassign $key clock owner
  lassign [dict get $failing $key] count worst
  puts $report [format "%-36s %9s %9s" "$clock $owner" $count $worst]
}
close $report
