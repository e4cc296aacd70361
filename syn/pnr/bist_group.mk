# ============================================================================
# bist_group.mk : layout of one BIST group with its BIRA, large build
# ============================================================================

export DESIGN_NAME     = sw_bist_group
export DESIGN_NICKNAME = bist_group
RTL_LIST               = rtl/bist/sw_bist.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
