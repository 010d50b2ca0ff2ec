export DESIGN_NAME = sfx_out_tracker_unit
export DESIGN_NICKNAME = sfx_out_tracker

UNIT_WRAPPER = syn/wrap/sfx_out_tracker_unit.sv

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
