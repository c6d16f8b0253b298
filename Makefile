# Bressay-FTL build, lint and test entry points
SHELL        := /bin/bash
TOP          := bft_top
BUILD        := build
FILELIST     := rtl/bft.f
VERILATOR    ?= verilator
YOSYS        ?= yosys
SLANG        ?= slang
JOBS         ?= $(shell nproc)
export TMPDIR := /tmp

# Sources named in the file list, for dependencies
RTL_SRCS     := $(shell grep -v '^+' $(FILELIST))
UNIT_MKS     := $(wildcard dv/unit/*/unit.mk)
UNITS        := $(patsubst dv/unit/%/unit.mk,%,$(UNIT_MKS))

.PHONY: all lint lint-verilator lint-slang elab test test-units model sim test-top measure \
        synth pnr mutants formal coverage clean help

all: lint elab test

help:
	@echo "lint elab test model sim test-top measure synth pnr mutants clean"

# Lint: Verilator -Wall and slang on the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(FILELIST) rtl/lint.vlt --top-module $(TOP)
	@echo "lint-verilator: clean"

# Waived: integer literals compared with unsigned fields (sign-compare) and
# unsized constants in assignments (width and conversion warnings) are the
# usual Verilog-2005 idiom; unused and case-default findings are left to
# Verilator, which reports them with per-line waivers.
lint-slang:
	$(SLANG) -f $(FILELIST) --top $(TOP) -Weverything -Wno-unused -Wno-implicit-conv \
	  -Wno-width-trunc -Wno-width-expand -Wno-arith-op-mismatch \
	  -Wno-sign-conversion -Wno-unused-but-set-net -Wno-case-default -Wno-sign-compare -Werror
	@echo "lint-slang: clean"

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	@echo "elab: clean"

# Tests: unit testbenches and the top-level harness
test:
	python3 scripts/run_tests.py --jobs $(JOBS) $(addprefix unit-,$(UNITS)) sim-selftest test-top

include $(UNIT_MKS)
-include dv/sim/sim.mk
include dv/model/model.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

# Synthesis on ASAP7: SYNTH_TOP=bft_top or any unit top
SYNTH_TOP    ?= bft_top
synth:
	DESIGN_NAME=$(SYNTH_TOP) BUILD=$(BUILD) bash syn/run_synth.sh

pnr:
	bash syn/run_pnr.sh

# Line, branch and cover-point coverage of the passing top-level tests, less the exclusions of
# dv/tests/cases/coverage_exclusions.txt; COV_TESTS names a subset, COV_BUILD=0 measures the
# harness already built
COV_TESTS ?=
COV_BUILD ?= 1
coverage:
	python3 scripts/coverage.py --sim-dir $(SIM_DIR)/cov --jobs 2 --tests "$(COV_TESTS)" \
	  $(if $(filter 0,$(COV_BUILD)),--no-build,)

# Units whose mutant share is not yet in CI (none)
MUTANT_PENDING_UNITS ?=

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) --skip-units $(MUTANT_PENDING_UNITS)

clean:
	rm -rf $(BUILD)
