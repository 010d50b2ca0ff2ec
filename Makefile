SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

TOP := sfx_duo
FILE_LIST := rtl/sfx_duo.f
# Every shipped build, linted and elaborated from rtl/<top>.f.
BUILD_TOPS := sfx_duo sfx_quad
MACRO_LIST := rtl/sfx_macros.f
VLT := rtl/lint/verilator.vlt
ELAB_OUT := build/elab
JOBS ?= $(shell nproc)

.PHONY: all lint elab $(BUILD_TOPS:%=lint-%) $(BUILD_TOPS:%=elab-%) test mutants formal model size synth pnr \
	soak coverage

all: lint elab test

# Verilator needs the macro models to resolve the RAM wrappers. Every warning
# fails unless rtl/lint/verilator.vlt waives it.
lint: $(BUILD_TOPS:%=lint-%)

$(BUILD_TOPS:%=lint-%): lint-%:
	verilator --lint-only -Wall $(VLT) -f $(MACRO_LIST) -f rtl/$*.f --top-module $*
	slang -Werror -f $(MACRO_LIST) -f rtl/$*.f --top $*

# The macros and the ICG cell come in as blackboxes from the platform's Liberty files.
# The duo build keeps build/elab, and every other build gets its own folder.
# The builds are elaborated side by side, each Yosys taking one core and about 3 GB.
elab:
	$(MAKE) --no-print-directory --output-sync=target -j 2 $(BUILD_TOPS:%=elab-%)

elab_out = $(if $(filter $(TOP),$(1)),$(ELAB_OUT),$(ELAB_OUT)_$(1:sfx_%=%))

$(BUILD_TOPS:%=elab-%): elab-%:
	rm -rf $(call elab_out,$*)
	mkdir -p $(call elab_out,$*)
	ELAB_FILE_LIST=rtl/$*.f ELAB_TOP=$* ELAB_OUT=$(call elab_out,$*) \
		yosys -q -l $(call elab_out,$*)/yosys.log -c syn/elab.tcl
	python3 syn/check_elab.py $(call elab_out,$*)

test:
	python3 dv/run_tests.py -j $(JOBS)

# Deliberate one-line faults of dv/mutants/mutants.tsv, each applied to a copy,
# then the planted faults that each equivalence proof of the table must catch.
mutants:
	python3 dv/mutants/run.py -j $(JOBS)
	python3 dv/mutants/equiv/planted.py

# SymbiYosys proofs of the link, the outbound CAM and the fabric port credits,
# their planted faults, and the link pair checker in Verilator.
formal:
	bash dv/formal/run.sh

model:
	bash dv/model/run.sh

# Outside CI: generic gates, flops and flop-array bits of every unit, with
# the hierarchy kept and the macros and ICG as blackboxes.
SIZE_OUT := build/size

size:
	rm -rf $(SIZE_OUT)
	mkdir -p $(SIZE_OUT)
	SIZE_FILE_LIST=$(FILE_LIST) SIZE_TOP=$(TOP) SIZE_OUT=$(SIZE_OUT) \
		yosys -q -l $(SIZE_OUT)/yosys.log -c syn/size.tcl
	python3 syn/size_report.py $(SIZE_OUT) --top $(TOP) | tee $(SIZE_OUT)/size.txt

# Outside CI: the random system tests of dv/sys/soak.txt and dv/quad/soak.txt,
# each run with a new seed. SOAK_ARGS passes run counts or a seed base.
soak:
	python3 dv/soak.py -j $(JOBS) $(SOAK_ARGS)

# Verilator line and branch coverage of rtl/ over every test list of both
# builds, per unit and for the block, and the cover points of rtl/chk, with
# its own builds in build/coverage.
coverage:
	python3 dv/coverage.py -j $(JOBS)

# Outside CI: the OpenROAD flow on syn/config.mk.
synth:
	bash syn/run_synth.sh synth

pnr:
	bash syn/run_synth.sh pnr
