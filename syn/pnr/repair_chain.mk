# ============================================================================
# repair_chain.mk : layout of one repair chain, large build
# ============================================================================

export DESIGN_NAME     = sw_repair_chain
export DESIGN_NICKNAME = repair_chain
RTL_LIST               = rtl/bist/sw_repair_chain.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
