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
	@echo "lint elab test model sim test-top measure synth pnr gate reset-x mutants clean"

# Lint: Verilator -Wall and slang on the shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@start=$$SECONDS; $(VERILATOR) --lint-only -Wall -f $(FILELIST) rtl/lint.vlt --top-module $(TOP) && \
	  echo "lint-verilator: clean in $$((SECONDS - start)) s"

# Waived: integer literals compared with unsigned fields (sign-compare) and
# unsized constants in assignments (width and conversion warnings) are the
# usual Verilog-2005 idiom; unused and case-default findings are left to
# Verilator, which reports them with per-line waivers.
lint-slang:
	@start=$$SECONDS; $(SLANG) -f $(FILELIST) --top $(TOP) -Weverything -Wno-unused -Wno-implicit-conv \
	  -Wno-width-trunc -Wno-width-expand -Wno-arith-op-mismatch \
	  -Wno-sign-conversion -Wno-unused-but-set-net -Wno-case-default -Wno-sign-compare -Werror && \
	  echo "lint-slang: clean in $$((SECONDS - start)) s"

# Elaboration: latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@start=$$SECONDS; $(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys && \
	  echo "elab: clean in $$((SECONDS - start)) s"

# Tests: unit testbenches and the top-level list on one pool of $(JOBS) CPU slots
test:
	python3 scripts/run_tests.py --jobs $(JOBS) --build $(BUILD) --sim-dir $(SIM_DIR) \
	  --fast-sim-dir $(BUILD)/simfast --top \
	  $(if $(filter 1,$(SIM_COV)),--coverage,) $(addprefix unit-,$(UNITS)) sim-selftest

include $(UNIT_MKS)
-include dv/sim/sim.mk
include dv/model/model.mk
include dv/mutants/mutants.mk
include dv/formal/formal.mk

# Synthesis on ASAP7: SYNTH_TOP=bft_top (bottom-up from the unit netlists) or any unit top.
# SYNTH_JOBS runs side by side; SYNTH_FLOW=whole takes bft_top through the flow in one run.
SYNTH_TOP    ?= bft_top
SYNTH_JOBS   ?= 2
SYNTH_FLOW   ?= bottomup
synth:
	DESIGN_NAME=$(SYNTH_TOP) BUILD=$(BUILD) SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_FLOW=$(SYNTH_FLOW) \
	  bash syn/run_synth.sh

pnr:
	BUILD=$(BUILD) bash syn/run_pnr.sh

# Gate-level checks on the netlists that make pnr left in the same BUILD: a top-level test with the
# unit's netlist in place of its RTL, and the unit's exit from reset from X in Icarus
GATE_DESIGNS ?= bft_ddr_arb
GATE_TEST    ?= write_read
# final: the routed netlist; synth: the netlist of the same run before placement
GATE_STAGE   ?= final
.PHONY: gate reset-x
gate:
	@status=0; for design in $(GATE_DESIGNS); do \
	  python3 dv/gate/gate.py sim --design $$design --build $(BUILD) --stage $(GATE_STAGE) \
	    --test $(GATE_TEST) --jobs $(SIM_JOBS) || status=1; \
	done; exit $$status

reset-x:
	@status=0; for design in $(GATE_DESIGNS); do \
	  python3 dv/gate/gate.py reset-x --design $$design --build $(BUILD) --stage $(GATE_STAGE) || status=1; \
	done; exit $$status

# Line, branch and cover-point coverage of the passing top-level tests, from the coverage files
# that make test (or make test-top) left in $(SIM_DIR)/dat, less the exclusions of
# dv/tests/cases/coverage_exclusions.txt. The top list runs first when it has not run.
coverage:
	@[ -f $(SIM_DIR)/top_results.txt ] || $(MAKE) --no-print-directory test-top
	python3 scripts/coverage.py --sim-dir $(SIM_DIR)

# Units whose mutant share is not yet in CI (none)
MUTANT_PENDING_UNITS ?=

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS) --skip-units $(MUTANT_PENDING_UNITS)

clean:
	rm -rf $(BUILD)
