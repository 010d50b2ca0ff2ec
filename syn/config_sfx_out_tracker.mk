export DESIGN_NAME = sfx_out_tracker_unit
export DESIGN_NICKNAME = sfx_out_tracker

UNIT_WRAPPER = syn/wrap/sfx_out_tracker_unit.sv

# One entry per group, 53,437 cells after synthesis. Fewer entries leave
# groups and their clock gates without flops and save little, because most
# of the unit does not scale with the entries. 16 entries would need a
# 32-row beat buffer, for which sfx_ram_1r1w has no macro.
# Layout only. make synth times the unit at its full size.
ifeq ($(SFX_FLOW_MODE),pnr)
  export VERILOG_TOP_PARAMS = ENTRIES 8
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
