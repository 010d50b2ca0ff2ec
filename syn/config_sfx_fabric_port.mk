export DESIGN_NAME = sfx_fabric_port_unit
export DESIGN_NICKNAME = sfx_fabric_port

UNIT_WRAPPER = syn/wrap/sfx_fabric_port_unit.sv

# Global routing overflowed at 40 % utilization (194 edges, spread over M2 to
# M7 around the eight FIFO macros), so the core is made larger.
export CORE_UTILIZATION = 30

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk
