# ============================================================================
# tap_cfg.mk : layout of the TAP side, large build
# ============================================================================

export DESIGN_NAME     = sw_tap_cfg
export DESIGN_NICKNAME = tap_cfg
RTL_LIST               = rtl/tap/sw_tap_cfg.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
