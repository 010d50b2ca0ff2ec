export DESIGN_NAME = sfx_link_switch_unit
export DESIGN_NICKNAME = sfx_link_switch

# The switch is timed as the quad build has it, with three links.
FILE_LIST = $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl/sfx_quad.f)
UNIT_WRAPPER = syn/wrap/sfx_link_switch_unit.sv

# The 4,916 pins set the die size, not the cells. At 40 % utilization the
# die has room for 1,788 of them.
export DIE_AREA  = 0 0 130 130
export CORE_AREA = 1.08 1.08 128.92 128.92

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
