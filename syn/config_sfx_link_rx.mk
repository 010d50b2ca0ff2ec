export DESIGN_NAME = sfx_link_rx

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
