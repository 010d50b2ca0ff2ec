export DESIGN_NAME = sfx_sharer_filter

# 16 sets, so the ways are flops instead of fakeram7_2048x39 macros. The pin
# table and its record RAM keep their full size.
# Layout only. make synth times the unit at its full size.
ifeq ($(SFX_FLOW_MODE),pnr)
  export VERILOG_TOP_PARAMS = SETS 16
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
