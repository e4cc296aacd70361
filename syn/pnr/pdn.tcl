# ============================================================================
# pdn.tcl : power grid of the kit, with a grid over the SRAM macros
# ============================================================================

source $::env(PLATFORM_DIR)/pdn.tcl

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------

add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match RM_IHPSG13_* [$master getName]]} {
    if {[$master getName] ni $sram_masters} {
      lappend sram_masters [$master getName]
    }
  }
}

# The macros bring their supplies up on vertical Metal4 straps. Metal5
# stripes cross them every 10 um, so every macro height meets its short
# VDD! straps at the bottom edge as well as VDDARRAY! and VSS!.
if {[llength $sram_masters] > 0} {
  define_pdn_grid -name {sram} -voltage_domains {CORE} -macro -cells $sram_masters \
    -halo {2.0 2.0}
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.2} -pitch {20.0} -offset {10.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
