# ============================================================================
# shift_seq.mk : layout of the sequencer, large build
# ============================================================================

export DESIGN_NAME     = sw_shift_seq
export DESIGN_NICKNAME = shift_seq
RTL_LIST               = rtl/sched/sw_shift_seq.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
