export DESIGN_NAME = sfx_link_switch_unit
export DESIGN_NICKNAME = sfx_link_switch

# The switch is timed as the quad build has it, with three links.
FILE_LIST = $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl/sfx_quad.f)
UNIT_WRAPPER = syn/wrap/sfx_link_switch_unit.sv

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
