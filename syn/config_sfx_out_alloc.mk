export DESIGN_NAME = sfx_out_alloc

# About 700 pins set the die size.
export DIE_AREA  = 0 0 40 40
export CORE_AREA = 1.08 1.08 38.92 38.92

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
