# ============================================================================
# slot_sched.mk : layout of the slot scheduler, large build
# ============================================================================

export DESIGN_NAME     = sw_slot_sched
export DESIGN_NICKNAME = slot_sched
RTL_LIST               = rtl/sched/sw_slot_sched.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
