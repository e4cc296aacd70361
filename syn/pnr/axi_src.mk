# ============================================================================
# axi_src.mk : layout of the in-system source, large build
# ============================================================================

export DESIGN_NAME     = sw_axi_src
export DESIGN_NICKNAME = axi_src
RTL_LIST               = rtl/src/sw_src.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
