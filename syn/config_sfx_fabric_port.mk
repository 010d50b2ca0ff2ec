export DESIGN_NAME = sfx_fabric_port_unit
export DESIGN_NICKNAME = sfx_fabric_port

UNIT_WRAPPER = syn/wrap/sfx_fabric_port_unit.sv

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
