# ============================================================================
# regs.mk : layout of the register block, large build
# ============================================================================

export DESIGN_NAME     = sw_regs
export DESIGN_NICKNAME = regs
RTL_LIST               = rtl/regs/sw_regs.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
