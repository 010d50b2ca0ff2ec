export DESIGN_NAME = sfx_power_mgr

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
