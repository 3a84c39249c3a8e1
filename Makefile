SHELL := /bin/bash
.DEFAULT_GOAL := all
export TMPDIR := /tmp

BUILD := build
JOBS ?= $(shell nproc)

RTL_LIST := rtl/hmp.f
SVA_LIST := dv/sva/sva.f
TOP := hmp_top

# shipped builds: default, smallest, intermediate and largest parameter sets
CONFIGS := default min mid max
PARAMS_default :=
PARAMS_min := NUM_CARRIERS=1 MEM_DEPTH=2 LUT_ENTRIES=16 NUM_CPG=2 CAPTURE_LEN=1024
PARAMS_mid := MEM_DEPTH=3 CAPTURE_LEN=2048
PARAMS_max := NUM_CARRIERS=2 MEM_DEPTH=4 LUT_ENTRIES=64 NUM_CPG=8 CAPTURE_LEN=4096

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Every simulation build counts line, branch and cover-point coverage; the mutant copies build without.
COVERAGE_FLAGS ?= --coverage-line --coverage-user
export HMP_COVERAGE_DIR := $(abspath $(BUILD))/unit/coverage

.PHONY: all lint lint-verilator lint-slang elab test coverage coverage-report

all: lint test elab

-include dv/model/model.mk
-include dv/model/signal.mk
-include dv/model/width.mk
-include dv/sim.mk
-include dv/unit/unit.mk
-include dv/mutants.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/formal.mk

lint: lint-verilator lint-slang

lint-verilator:
	@set -e; $(foreach config,$(CONFIGS),\
	  echo "verilator -Wall: $(config)"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -F $(RTL_LIST) --top-module $(TOP) \
	    $(addprefix -G,$(PARAMS_$(config)));)

lint-slang:
	@set -e; $(foreach config,$(CONFIGS),\
	  echo "slang: $(config)"; \
	  $(SLANG) --quiet -F $(RTL_LIST) --top $(TOP) $(foreach param,$(PARAMS_$(config)),-G $(param));)

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

test: model-check signal-check adapt-check unit-test sim
	HMP_BUILD=$(BUILD) $(PYTHON) dv/tests/run_tests.py --jobs $(JOBS) --record $(BUILD)/tests/durations.txt

# figures of the coverage that the test run left; coverage fails on a missed target,
# coverage-report only on missing or unreadable data
coverage: test
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD) --uncovered $(BUILD)/coverage_uncovered.txt --strict

coverage-report: test
	$(PYTHON) dv/scripts/coverage.py --build $(BUILD) --uncovered $(BUILD)/coverage_uncovered.txt
