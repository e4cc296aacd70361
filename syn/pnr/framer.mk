# ============================================================================
# framer.mk : layout of the framer, large build
# ============================================================================

export DESIGN_NAME     = sw_framer
export DESIGN_NICKNAME = framer
RTL_LIST               = rtl/framer/sw_framer.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
