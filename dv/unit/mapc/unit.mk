# Map cache and DDR arbiter unit tests; include from the top Makefile or run with make -f
MAPC_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build
MAPC_BUILD := $(MAPC_ROOT)/$(BUILD)/unit/mapc
MAPC_TBDIR := $(MAPC_ROOT)/dv/unit/mapc
MAPC_RTL := $(addprefix $(MAPC_ROOT)/, rtl/mapc/bft_mapc.v rtl/mapc/bft_mapc_way.v \
	rtl/mapc/bft_mapc_walk.v rtl/mapc/bft_mapc_line.v rtl/mapc/bft_mapc_mshr.v \
	rtl/mapc/bft_mapc_data.v rtl/mapc/bft_mapc_axi.v rtl/mapc/bft_mapc_tag.v \
	rtl/ddr_arb/bft_ddr_arb.v \
	rtl/common/bft_ram_1p.v rtl/common/bft_ram_1r1w.v rtl/common/bft_fifo.v rtl/common/bft_fifo_ram.v \
	rtl/common/bft_rr_arb.v rtl/common/bft_skid.v)
MAPC_SVA := $(addprefix $(MAPC_ROOT)/dv/sva/, bft_hs_check.sv bft_fifo_check.sv \
	bft_mapc_check.sv bft_mapc_mshr_check.sv bft_ddr_arb_check.sv bft_common_bind.sv \
	bft_mapc_bind.sv bft_mapc_replay_check.sv bft_mapc_replay_bind.sv \
	bft_mapc_line_check.sv bft_mapc_pass_check.sv bft_formal_mapc_check.sv bft_formal_mapc_bind.sv)
MAPC_VFLAGS := --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	-I$(MAPC_ROOT)/rtl/include -I$(MAPC_ROOT)/rtl/mapc -MAKEFLAGS OPT_FAST=-O1 \
	-CFLAGS "-std=c++17 -I$(MAPC_TBDIR)"

# UNIT_TEST=ddr_arb builds and runs the arbiter test alone, any other name one test of bft_mapc
.PHONY: unit-mapc
ifeq ($(UNIT_TEST),)
unit-mapc: $(MAPC_BUILD)/ddr_arb/Vbft_ddr_arb $(MAPC_BUILD)/mapc/Vbft_mapc
	$(MAPC_BUILD)/ddr_arb/Vbft_ddr_arb +verilator+rand+reset+2
	set -o pipefail; $(MAPC_BUILD)/mapc/Vbft_mapc +verilator+rand+reset+2 | tee $(MAPC_BUILD)/mapc.log
	@for figure in throughput_read throughput_write; do \
	  grep -q "^MEASURE mapc/$$figure ops_per_cycle" $(MAPC_BUILD)/mapc.log || \
	    { echo "unit-mapc: figure $$figure missing"; exit 1; }; \
	done
else ifeq ($(UNIT_TEST),ddr_arb)
unit-mapc: $(MAPC_BUILD)/ddr_arb/Vbft_ddr_arb
	$(MAPC_BUILD)/ddr_arb/Vbft_ddr_arb +verilator+rand+reset+2
else
unit-mapc: $(MAPC_BUILD)/mapc/Vbft_mapc
	$(MAPC_BUILD)/mapc/Vbft_mapc +verilator+rand+reset+2 --test=$(UNIT_TEST)
endif

# internal MSHR occupancy is read for the throughput figure, hence --public-flat-rw
$(MAPC_BUILD)/mapc/Vbft_mapc: $(MAPC_RTL) $(MAPC_SVA) $(MAPC_TBDIR)/tb_mapc.cpp \
		$(MAPC_TBDIR)/map_model.h $(MAPC_TBDIR)/axi_slave.h $(MAPC_ROOT)/rtl/mapc/bft_mapc_defs.vh
	mkdir -p $(@D)
	verilator $(MAPC_VFLAGS) --public-flat-rw --top-module bft_mapc -Mdir $(@D) \
		$(MAPC_RTL) $(MAPC_SVA) $(MAPC_TBDIR)/tb_mapc.cpp

$(MAPC_BUILD)/ddr_arb/Vbft_ddr_arb: $(MAPC_RTL) $(MAPC_SVA) $(MAPC_TBDIR)/tb_ddr_arb.cpp \
		$(MAPC_TBDIR)/axi_slave.h
	mkdir -p $(@D)
	verilator $(MAPC_VFLAGS) --top-module bft_ddr_arb -Mdir $(@D) \
		$(MAPC_RTL) $(MAPC_SVA) $(MAPC_TBDIR)/tb_ddr_arb.cpp
