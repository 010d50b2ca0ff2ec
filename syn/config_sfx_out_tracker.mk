export DESIGN_NAME = sfx_out_tracker_unit
export DESIGN_NICKNAME = sfx_out_tracker

UNIT_WRAPPER = syn/wrap/sfx_out_tracker_unit.sv

# One entry per group. 16 entries would need a 32-row beat buffer, for which
# sfx_ram_1r1w has no macro, and 32 entries are about half of the full unit.
export VERILOG_TOP_PARAMS = ENTRIES 8

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
