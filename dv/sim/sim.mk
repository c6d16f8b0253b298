# Top-level Verilator testbench: build, test list and measurements
# Run from the repository root, either included by the Makefile or with make -f dv/sim/sim.mk

SIM_DIR ?= build/sim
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
VERILATOR ?= verilator
SIM_CXX ?= g++

SIM_TRACE_FLAGS := $(if $(filter 1,$(SIM_TRACE)),--trace-fst -CFLAGS -DBFT_TRACE,)

SIM_VFLAGS := --cc --exe --build -O1 -j $(SIM_JOBS) \
  --x-assign unique --x-initial unique --assert \
  --top-module bft_top -Wno-fatal -Wno-lint -Wno-style \
  -f rtl/bft.f $(SIM_SVA) \
  -CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/sim -I$(CURDIR)/sw/include" \
  $(SIM_TRACE_FLAGS) -Mdir $(SIM_DIR)/obj -o ../bressay_sim

.PHONY: sim test-top measure sim-selftest

sim: $(SIM_BIN)

$(SIM_BIN): $(SIM_SRCS) $(SIM_HDRS) $(SIM_RTL) $(SIM_SVA) rtl/bft.f sw/include/bft_regs.h
	@mkdir -p $(SIM_DIR)
	$(VERILATOR) $(SIM_VFLAGS) $(abspath $(SIM_SRCS))

# Each test prints one RESULT line; a failure listed in the known-issues file does not fail the target
test-top: $(SIM_BIN)
	@mkdir -p $(SIM_DIR)/logs
	@grep -v '^#' $(TOP_LIST) | grep -v '^ *$$' | \
	  xargs -P $(TOP_JOBS) -L 1 sh -c '$(SIM_BIN) --test "$$0" "$$@" +verilator+rand+reset+2 \
	    > $(SIM_DIR)/logs/$$0.log 2>&1; grep "^RESULT" $(SIM_DIR)/logs/$$0.log || \
	    echo "RESULT top/$$0 FAIL no result line (see $(SIM_DIR)/logs/$$0.log)"' \
	  | tee $(SIM_DIR)/top_results.txt
	@awk -v known=$(TOP_KNOWN) ' \
	  BEGIN { while ((getline l < known) > 0) { split(l, w, " "); if (w[1] !~ /^#/ && w[1] != "") k["top/" w[1]] = 1 } } \
	  /^RESULT/ { if ($$3 == "PASS") p++; else { n++; if (!($$2 in k)) { u++; print "unexpected failure: " $$2 } } } \
	  END { printf "%d passed, %d failed\n", p, n; if (u) { print u " failures are not in the known-issues list"; exit 1 } }' \
	  $(SIM_DIR)/top_results.txt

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
	  $(SIM_BIN) $(2) --tag $(1) +verilator+rand+reset+2 > $$log 2>&1; rc=$$?; \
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
	$(call sim_measure,$@,--test measure_throughput --ddr-latency 220 --user-capacity 0x80000)

measure-write: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput_write --user-capacity 0x80000 $(MEASURE_SHORT_NAND))

measure-mixed: $(SIM_BIN)
	$(call sim_measure,$@,--test measure_throughput_mixed --user-capacity 0x80000 $(MEASURE_SHORT_NAND))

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
