# Top-level Verilator testbench: build, test list and measurements
# Run from the repository root, either included by the Makefile or with make -f dv/sim/sim.mk

BUILD ?= build
SIM_DIR ?= $(BUILD)/sim
SIM_BIN := $(SIM_DIR)/bressay_sim
SIM_SRCS := $(filter-out dv/sim/selftest.cpp,$(wildcard dv/sim/*.cpp))
SIM_HDRS := $(wildcard dv/sim/*.h)
SIM_MODEL_SRCS := dv/sim/common.cpp dv/sim/nand.cpp dv/sim/ddr.cpp dv/sim/refmodel.cpp dv/sim/jformat.cpp
SIM_RTL := $(shell grep -v '^[+#]' rtl/bft.f 2>/dev/null)
SIM_SVA := $(wildcard dv/sva/*.sv)
SIM_JOBS ?= 2
TOP_JOBS ?= 4
TOP_LIST ?= dv/tests/cases/top.list
TOP_KNOWN ?= dv/tests/cases/top_known.list
SIM_TRACE ?= 0
# The one harness build counts line, branch and cover-point coverage, so that make test and
# make coverage share it; SIM_COV=0 builds it without
SIM_COV ?= 1
VERILATOR ?= verilator
SIM_CXX ?= g++
JOBS ?= $(shell nproc)

SIM_TRACE_FLAGS := $(if $(filter 1,$(SIM_TRACE)),--trace-fst -CFLAGS -DBFT_TRACE,)

SIM_COV_FLAGS := $(if $(filter 1,$(SIM_COV)),--coverage-line --coverage-user dv/sim/coverage.vlt,)

# Every assertion and cover point asks the Verilator runtime each cycle whether it is enabled, and
# at plain -O1 those out-of-line calls took a fifth of the run time. Link-time optimisation with
# constant-argument cloning and small-function inlining folds most of them into loads.
SIM_LTO ?= 1
SIM_OPT_GLOBAL ?= -O2
SIM_LTO_FLAGS := $(if $(filter 1,$(SIM_LTO)),-CFLAGS "-flto=$(SIM_JOBS) -fipa-cp -fipa-cp-clone \
  -finline-small-functions" -LDFLAGS -flto=$(SIM_JOBS),)

# The one-time set-up code (coverage point tables above all) is huge and runs once, so it is
# compiled without optimisation; -O1 elsewhere runs as fast as -O2 here and builds sooner.
SIM_VFLAGS := --cc --exe --build -O1 -j $(SIM_JOBS) $(SIM_COV_FLAGS) \
  --x-assign unique --x-initial unique --assert \
  --top-module bft_top -Wno-fatal -Wno-lint -Wno-style \
  -f rtl/bft.f $(SIM_SVA) \
  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/sim -I$(CURDIR)/sw/include" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=$(SIM_OPT_GLOBAL) OPT_SLOW=-O0" $(SIM_LTO_FLAGS) \
  $(SIM_TRACE_FLAGS) -Mdir $(SIM_DIR)/obj -o ../bressay_sim

.PHONY: sim test-top measure sim-selftest

sim: $(SIM_BIN)

$(SIM_BIN): $(SIM_SRCS) $(SIM_HDRS) $(SIM_RTL) $(SIM_SVA) rtl/bft.f sw/include/bft_regs.h dv/sim/sim.mk \
  dv/sim/coverage.vlt
	@mkdir -p $(SIM_DIR)
	rm -rf $(SIM_DIR)/src && mkdir -p $(SIM_DIR)/src && cp -r rtl $(SIM_DIR)/src/
	$(VERILATOR) $(SIM_VFLAGS) $(abspath $(SIM_SRCS))

# Each test prints one RESULT line; a failure listed in the known-issues files does not fail the
# target. The tests run in list order on $(JOBS) slots, and their coverage files go to $(SIM_DIR)/dat.
test-top:
	python3 scripts/run_tests.py --jobs $(JOBS) --sim-dir $(SIM_DIR) --fast-sim-dir $(BUILD)/simfast --top \
	  $(if $(filter 1,$(SIM_COV)),--coverage,)

# The long top-level tests, outside CI for their length, on a harness without coverage counters
LONG_DIR ?= $(BUILD)/long
.PHONY: test-long
test-long:
	python3 scripts/run_tests.py --jobs $(JOBS) --sim-dir $(LONG_DIR) --top \
	  --top-list dv/tests/cases/top_long.list --fast-list ""

# Measurements of the targets. Each run must exit 0 and print at least one figure; a crash, a missed
# target (the run throws and prints RESULT ... FAIL) or a run that prints no figure fails its target.
# Logs are kept in $(SIM_DIR)/logs/<target>.log.
MEASURE_TARGETS := measure-latency measure-read measure-write measure-mixed measure-gc-throughput \
  measure-wa-greedy measure-wa-cb measure-reconfig measure-flush measure-journal
MEASURE_WA_NAND := --t-read 100 --t-prog 400 --t-erase 1000 --t-xfer 4
# Write and mixed throughput: short NAND times, so that programs are not the limit
MEASURE_SHORT_NAND := --t-read 100 --t-prog 200 --t-erase 500 --t-xfer 2

.PHONY: $(MEASURE_TARGETS) measure-throughput measure-wa

define sim_measure
	@mkdir -p $(SIM_DIR)/logs
	@log=$(SIM_DIR)/logs/$(1).log; \
	  $(SIM_BIN) $(2) --tag $(1) +verilator+rand+reset+2 \
	    +verilator+coverage+file+$(SIM_DIR)/logs/$(1).dat > $$log 2>&1; rc=$$?; \
	  grep -E '^(MEASURE|REPORT|RESULT)' $$log; \
	  if [ $$rc -ne 0 ]; then echo "$(1): FAIL, exit $$rc (see $$log)"; exit 1; fi; \
	  if ! grep -qE '^(MEASURE|REPORT)' $$log; then echo "$(1): FAIL, no figure printed (see $$log)"; exit 1; fi; \
	  if ! grep -qE '^RESULT .* PASS' $$log; then echo "$(1): FAIL, no passing RESULT line (see $$log)"; exit 1; fi
endef

measure: $(MEASURE_TARGETS)
measure-throughput: measure-read measure-write measure-mixed measure-gc-throughput
measure-wa: measure-wa-greedy measure-wa-cb

measure-latency: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_hit_latency)

measure-read: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput --ddr-latency 220 --user-capacity 0x30000)

measure-write: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput_write --user-capacity 0x30000 $(MEASURE_SHORT_NAND))

measure-mixed: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput_mixed --user-capacity 0x30000 $(MEASURE_SHORT_NAND))

measure-gc-throughput: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput_gc --fast-nand --max-cycles 20000000)

measure-wa-greedy: $(SIM_BIN)
	$(call sim_measure,$@,--geom small --workload randwrite --fills 2 --seed 11 --report wa --gc-policy greedy \
	  $(MEASURE_WA_NAND) --max-cycles 200000000)

measure-wa-cb: $(SIM_BIN)
	$(call sim_measure,$@,--geom small --workload randwrite --fills 2 --seed 11 --report wa --gc-policy cb \
	  $(MEASURE_WA_NAND) --max-cycles 200000000)

measure-reconfig: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_reconfig --max-cycles 20000000)

measure-flush: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_flush)

measure-journal: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_journal)

# Plain C++ check of the device models, no RTL needed
sim-selftest: $(SIM_DIR)/model_selftest
	$(SIM_DIR)/model_selftest

$(SIM_DIR)/model_selftest: dv/sim/selftest.cpp $(SIM_MODEL_SRCS) $(SIM_HDRS)
	@mkdir -p $(SIM_DIR)
	$(SIM_CXX) -O1 -std=c++17 -Wall -Idv/sim -Isw/include -o $@ dv/sim/selftest.cpp $(SIM_MODEL_SRCS)

# Power-cut soak, outside CI: the requirement's mixed 70/30 run with reconfiguration every 100,000
# cycles and 50 power cuts, on three seeds, each with every recovery check and audit. It builds its
# own harness without coverage counters and runs the seeds side by side.
SOAK_DIR ?= $(BUILD)/soak
SOAK_SEEDS ?= 3 4 5
SOAK_ARGS ?= --workload mixed70 --reconfig-every 100000 --powercuts 50
SOAK_TESTS ?=

.PHONY: soak
soak:
	@$(MAKE) --no-print-directory sim SIM_DIR=$(SOAK_DIR) SIM_COV=0 SIM_JOBS=$(SIM_JOBS)
	@mkdir -p $(SOAK_DIR)/logs
	@status=0; pids=""; \
	  for seed in $(SOAK_SEEDS); do \
	    $(SOAK_DIR)/bressay_sim $(SOAK_ARGS) --seed $$seed --tag soak_seed$$seed +verilator+rand+reset+2 \
	      > $(SOAK_DIR)/logs/seed$$seed.log 2>&1 & pids="$$pids $$!"; \
	  done; \
	  for test in $(SOAK_TESTS); do \
	    $(SOAK_DIR)/bressay_sim --test $$test +verilator+rand+reset+2 \
	      > $(SOAK_DIR)/logs/$$test.log 2>&1 & pids="$$pids $$!"; \
	  done; \
	  for pid in $$pids; do wait $$pid || status=1; done; \
	  for log in $(SOAK_DIR)/logs/*.log; do \
	    grep -E '^(REPORT|RESULT)' $$log || { echo "soak: FAIL, no result line in $$log"; status=1; }; \
	    grep -qE '^RESULT .* PASS' $$log || status=1; \
	  done; \
	  if [ $$status -ne 0 ]; then echo "soak: FAIL"; exit 1; fi; echo "soak: PASS"
