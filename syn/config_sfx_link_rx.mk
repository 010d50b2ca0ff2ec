export DESIGN_NAME = sfx_link_rx

# Hold repair aims 10 ps past zero. It runs on estimated parasitics, and at
# zero margin three address pins of the response queue's macros came out of
# routing 1.0 ps short at BC.
export HOLD_SLACK_MARGIN = 10

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
