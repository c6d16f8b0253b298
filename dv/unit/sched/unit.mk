# Die scheduler testbench
SCHED_BUILD := $(BUILD)/unit/sched
SCHED_SEED  ?= 11
SCHED_SRCS  := rtl/common/bft_fifo.v rtl/common/bft_skid.v rtl/common/bft_rr_arb.v \
               rtl/common/bft_ram_1r1w.v rtl/sched/bft_sched_dieq.v rtl/sched/bft_sched_chan.v \
               rtl/sched/bft_sched_status.v rtl/sched/bft_sched.v
SCHED_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_common_bind.sv \
               dv/sva/bft_sbt_check.sv dv/sva/bft_sched_check.sv dv/sva/bft_sbt_sched_bind.sv \
               dv/sva/bft_sched_pick_check.sv dv/sva/bft_sched_pick_bind.sv

.PHONY: unit-sched
unit-sched: $(SCHED_BUILD)/Vbft_sched
	$(SCHED_BUILD)/Vbft_sched +verilator+rand+reset+2 +verilator+seed+$(SCHED_SEED) $(UNIT_TEST)

$(SCHED_BUILD)/Vbft_sched: $(SCHED_SRCS) $(SCHED_SVA) dv/unit/sched/tb_sched.cpp \
                           rtl/include/bft_defs.vh rtl/sched/bft_sched_defs.vh
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include +incdir+rtl/sched --top-module bft_sched \
	  --Mdir $(SCHED_BUILD)/obj -o ../Vbft_sched -CFLAGS -O1 \
	  $(SCHED_SRCS) $(SCHED_SVA) dv/unit/sched/tb_sched.cpp
