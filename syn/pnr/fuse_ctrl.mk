# ============================================================================
# fuse_ctrl.mk : layout of the fuse controller, large build
# ============================================================================

export DESIGN_NAME     = sw_fuse_ctrl
export DESIGN_NICKNAME = fuse_ctrl
RTL_LIST               = rtl/fuse/sw_fuse.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
