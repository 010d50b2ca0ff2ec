SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c

TOP := sfx_duo
FILE_LIST := rtl/sfx_duo.f
MACRO_LIST := rtl/sfx_macros.f
VLT := rtl/lint/verilator.vlt
ELAB_OUT := build/elab
JOBS ?= $(shell nproc)

.PHONY: all lint elab test mutants formal model size synth pnr

all: lint elab test

# Verilator needs the macro models to resolve the RAM wrappers. Every warning
# fails unless rtl/lint/verilator.vlt waives it.
lint:
	verilator --lint-only -Wall $(VLT) -f $(MACRO_LIST) -f $(FILE_LIST) --top-module $(TOP)
	slang -Werror -f $(MACRO_LIST) -f $(FILE_LIST) --top $(TOP)

# The macros and the ICG cell come in as blackboxes from the platform's Liberty files.
elab:
	rm -rf $(ELAB_OUT)
	mkdir -p $(ELAB_OUT)
	ELAB_FILE_LIST=$(FILE_LIST) ELAB_TOP=$(TOP) ELAB_OUT=$(ELAB_OUT) \
		yosys -q -l $(ELAB_OUT)/yosys.log -c syn/elab.tcl
	python3 syn/check_elab.py $(ELAB_OUT)

test:
	python3 dv/run_tests.py -j $(JOBS)

# Deliberate one-line faults of dv/mutants/mutants.tsv, each applied to a copy.
mutants:
	python3 dv/mutants/run.py -j $(JOBS)

# SymbiYosys link proofs with their planted faults, and the concurrent checker run.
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

# Outside CI: the OpenROAD flow on syn/config.mk.
synth:
	bash syn/run_synth.sh synth

pnr:
	bash syn/run_synth.sh pnr
