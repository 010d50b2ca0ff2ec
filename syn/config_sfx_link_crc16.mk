export DESIGN_NAME = sfx_link_crc16

# The 304 pins set the die size, not the cells.
export DIE_AREA  = 0 0 30 30
export CORE_AREA = 1.08 1.08 28.92 28.92

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
