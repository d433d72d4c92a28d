SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
PYTHON ?= python3
BUILDS := mem stream
TOP_mem := vn_eq_mem_top
TOP_stream := vn_eq_stream_top
FLIST_mem := rtl/vn_eq_mem.f
FLIST_stream := rtl/vn_eq_stream.f

.PHONY: all lint lint-verilator lint-slang elab test test-model test-units test-resampler mutants help

all: lint elab test

help:
	@echo "lint          Verilator -Wall and slang on each build"
	@echo "elab          synthesis lint of each build (latches, loops, undriven and multiply driven nets)"
	@echo "test          model self-tests, unit testbenches and top-level tests"
	@echo "test-units    unit testbenches: test-sin, test-ingest, test-aaf, test-resampler, test-bps,"
	@echo "              test-adapt, test-adapt-grad, test-add-tree, test-foe"
	@echo "throughput    symbols per clock of the memory build, loops open and closed"
	@echo "formal        bounded and unbounded proofs, and their wrappers in the simulator"
	@echo "mutants       mutant table, each row on a copy of the tree"
	@echo "coverage      line and branch coverage and the plan's cover points over the top-level tests"
	@echo "accuracy, acquisition, acquisition-twin, timing-twin, count-study   studies outside CI"
	@echo "synth, pnr, pnr-equiv, gate, gate-unit-<unit>   synthesis, layout and sign-off outside CI"
	@echo "              (tools/README.rst)"

# lint
lint: lint-verilator lint-slang

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	verilator --lint-only -Wall rtl/lint/waivers.vlt --top-module $(TOP_$*) -f $(FLIST_$*)

lint-slang: $(addprefix lint-slang-,$(BUILDS))

lint-slang-%:
	slang --top $(TOP_$*) -f $(FLIST_$*)

# model self-tests and unit testbenches run ahead of the top-level tests
test: test-model test-units

# reference model self-tests
test-model:
	$(PYTHON) -m unittest discover -s dv/model -p 'test_*.py'

# unit testbenches (the stream input and ingest ones join from their own includes)
test-units: test-resampler test-bps test-adapt test-adapt-grad test-add-tree test-foe

test-resampler:
	$(MAKE) -C dv/unit/resampler BUILD=$(abspath $(BUILD))/unit/resampler PYTHON=$(PYTHON)

# one-line faults of the units whose own tests pass, each on a copy of the tree
MUTANT_JOBS ?= 4

mutants:
	$(PYTHON) dv/mutants/run.py --units dv/mutants/ci_units.txt --work $(abspath $(BUILD))/mutants \
	  --jobs $(MUTANT_JOBS)

include tools/flow.mk
include dv/unit/bps/bps.mk
include dv/unit/adapt/adapt.mk
include dv/unit/adapt_grad/adapt_grad.mk
include dv/unit/add_tree/add_tree.mk
include dv/unit/foe/foe.mk
include dv/formal/formal.mk
include tools/synth.mk
include dv/tb.mk
include dv/accuracy.mk
include dv/coverage.mk
