export DESIGN_NAME = sfx_in_tracker_unit
export DESIGN_NICKNAME = sfx_in_tracker

UNIT_WRAPPER = syn/wrap/sfx_in_tracker_unit.sv

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
