export DESIGN_NAME = sfx_phy_beat

FILE_LIST = $(abspath $(dir $(lastword $(MAKEFILE_LIST)))../rtl/sfx_quad.f)

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
