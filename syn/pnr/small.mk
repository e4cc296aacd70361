# ============================================================================
# small.mk : layout of the small build, whole
# ============================================================================

export DESIGN_NAME     = sw_psn
export DESIGN_NICKNAME = small
RTL_LIST               = rtl/sw_psn_small.f

# The 18 SRAM macros leave the default utilization too congested for the
# detailed router, which held about 20 spacing violations after 80 minutes.
export CORE_UTILIZATION = 32

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk

# Hold is repaired with more margin here, because the routed small build
# kept -0.031 ns of hold slack at the slow corner with 0.2 ns and -0.046 ns
# with 0.3 ns.
export HOLD_SLACK_MARGIN = 0.4
