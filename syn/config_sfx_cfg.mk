export DESIGN_NAME = sfx_cfg

# The event counts of the duo bridge, so the error log has its shipped width.
export VERILOG_TOP_PARAMS = FP_EVENTS 2 OT_EVENTS 6 IT_EVENTS 6 XS_EVENTS 5 FILTER_EVENTS 3 LINK_EVENTS 3

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
