# ============================================================================
# small.mk : layout of the small build, whole
# ============================================================================

export DESIGN_NAME     = sw_psn
export DESIGN_NICKNAME = small
RTL_LIST               = rtl/sw_psn_small.f

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
