export DESIGN_NAME = sfx_sharer_filter

# 16 sets, so the ways are flops instead of fakeram7_2048x39 macros. The pin
# table and its record RAM keep their full size.
export VERILOG_TOP_PARAMS = SETS 16

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
