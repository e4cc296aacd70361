# ============================================================================
# common.mk : layout settings shared by every run
# ============================================================================

SW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = ihp-sg13g2
export SDC_FILE = $(SW_ROOT)/syn/sw_psn.sdc

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNERS = slow fast

# Hold is repaired to 0.2 ns, so that the slack left after extraction of the
# routed wires stays positive at the fast corner.
export HOLD_SLACK_MARGIN = 0.2

# ----------------------------------------------------------------------------
# SRAM macros
# ----------------------------------------------------------------------------

# The macros of a run are those that its synthesized netlist instantiates.
SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ohE '^[[:space:]]*RM_IHPSG13_[A-Za-z0-9_]+' \
                 $(SYNTH_NETLIST_FILES) 2> /dev/null))

export ADDITIONAL_LEFS      += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS       += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach macro,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)

export MACRO_PLACE_HALO ?= 20 20

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------

# The power ring needs 20 um between die and core.
export CORE_UTILIZATION ?= 40
export CORE_MARGIN      = 20
export PLACE_DENSITY    ?= 0.60

export PDN_TCL = $(SW_ROOT)/syn/pnr/pdn.tcl

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

export POST_FINAL_REPORT_TCL = $(SW_ROOT)/syn/pnr/report.tcl
