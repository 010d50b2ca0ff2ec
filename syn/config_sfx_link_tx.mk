export DESIGN_NAME = sfx_link_tx

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
