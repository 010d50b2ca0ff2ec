export PLATFORM        = asap7
export DESIGN_NAME     ?= sfx_duo
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

SFX_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
FILE_LIST ?= $(SFX_ROOT)/rtl/sfx_duo.f

export WORK_HOME ?= $(SFX_ROOT)/build/syn

# SOURCES
# The flow's slang call already defines SYNTHESIS, which selects the macro and
# ICG paths of the wrappers. The fakeram models are left out because the
# Liberty views below stand for them.
ifeq ($(wildcard $(FILE_LIST)),)
  $(error file list $(FILE_LIST) not found)
endif
LIST_WORDS := $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(FILE_LIST))
ifneq ($(filter -f -F -v -y,$(LIST_WORDS)),)
  $(error $(FILE_LIST): nested lists and library options are not supported)
endif
LIST_PATHS  = $(foreach word,$(1),$(if $(filter /%,$(word)),$(word),$(SFX_ROOT)/$(word)))
LIST_FILES := $(filter-out +% -% rtl/macros/%,$(LIST_WORDS))

export VERILOG_FILES        = $(call LIST_PATHS,$(LIST_FILES) $(UNIT_WRAPPER))
export VERILOG_INCLUDE_DIRS = $(call LIST_PATHS,$(patsubst +incdir+%,%,$(filter +incdir+%,$(LIST_WORDS))))
export VERILOG_DEFINES      = $(patsubst +define+%,-D %,$(filter +define+%,$(LIST_WORDS)))
export SDC_FILE             = $(SFX_ROOT)/syn/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# A unit top keeps the configuration, arbiter, search, filter and link control
# interfaces as ports, which slang accepts because they take no type
# parameter. Streams are typed, so a unit with stream ports gets a flat-port
# top in syn/wrap (UNIT_WRAPPER).
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The CompAck table's entries (entry_q in sfx_in_ack_table, 40 entries that
# Yosys counts as 64 x 85 bits) are compared by the line CAM every cycle, so
# they stay in flops and no macro can hold them. The limit is raised to
# exactly that size, and the run summary lists every array above 4,096 bits
# so that another one is seen.
export SYNTH_MEMORY_MAX_BITS = 5440

# MACROS
MACROS = fakeram7_2048x39 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The fakeram Liberty views have one corner only, so the same view is read at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
ifeq ($(DIE_AREA),)
  export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# The machine is shared, so the flow takes two cores at most.
export NUM_CORES ?= $(shell n=$$(nproc); echo $$(( n < 2 ? n : 2 )))
