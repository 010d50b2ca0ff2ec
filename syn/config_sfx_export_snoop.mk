export DESIGN_NAME = sfx_export_snoop_unit
export DESIGN_NICKNAME = sfx_export_snoop

UNIT_WRAPPER = syn/wrap/sfx_export_snoop_unit.sv

# The smallest pools that keep the 64-row data buffer macro. The 64 contexts
# of the inbound entries are fixed by IN_ENTRIES.
# Layout only. make synth times the unit at its full size.
ifeq ($(SFX_FLOW_MODE),pnr)
  export VERILOG_TOP_PARAMS = FOREIGN_ENTRIES 8 EVICTION_ENTRIES 16
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
