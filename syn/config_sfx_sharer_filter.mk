export DESIGN_NAME = sfx_sharer_filter

# Laid out at its full size, with the 16 ways in fakeram7_2048x39 macros.
# Fewer sets put the ways in flops and double the cells (104,446 at 16 sets
# against 50,092 at full size).

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
