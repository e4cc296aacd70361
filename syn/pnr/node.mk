# ============================================================================
# node.mk : layout of one scan node, large build
# ============================================================================

export DESIGN_NAME     = sw_node
export DESIGN_NICKNAME = node
RTL_LIST               = rtl/node/sw_node.f

# The reset ports carry the chip's synchronized resets.
export SYNC_RESET_PORTS = 1

include $(dir $(lastword $(MAKEFILE_LIST)))common.mk
