export DESIGN_NAME = sfx_sharer_filter

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
