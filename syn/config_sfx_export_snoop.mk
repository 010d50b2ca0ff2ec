export DESIGN_NAME = sfx_export_snoop_unit
export DESIGN_NICKNAME = sfx_export_snoop

UNIT_WRAPPER = syn/wrap/sfx_export_snoop_unit.sv

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
