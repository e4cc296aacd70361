# ============================================================================
# egress.mk : layout of the egress, large build
# ============================================================================

export DESIGN_NAME     = sw_egress
export DESIGN_NICKNAME = egress
RTL_LIST               = rtl/egress/sw_egress.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
