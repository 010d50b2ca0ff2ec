export DESIGN_NAME = sfx_link
export DESIGN_NICKNAME = sfx_link_quad

# One of the three links of the quad build, with two-cycle flit slots for the
# 152-lane PHY and the receive hold queues.
FILE_LIST = $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl/sfx_quad.f)
export VERILOG_TOP_PARAMS = SOCKETS 4 SLOT_CYCLES 2 RX_HOLD 1

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
