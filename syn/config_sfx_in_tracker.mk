export DESIGN_NAME = sfx_in_tracker_unit
export DESIGN_NICKNAME = sfx_in_tracker

UNIT_WRAPPER = syn/wrap/sfx_in_tracker_unit.sv

# The smallest sizes the tracker takes with one entry per group. 16 request
# entries would need a 32-row data buffer, for which sfx_ram_1r1w has no
# macro, and 16 remote snoop entries keep the 64-row snoop buffer macro.
# Layout only. make synth times the unit at its full size.
ifeq ($(SFX_FLOW_MODE),pnr)
  export VERILOG_TOP_PARAMS = ENTRIES 8 ACK_SLOTS 8 SNOOP_ENTRIES 16
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
