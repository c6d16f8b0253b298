# Superblock table testbench
SBT_BUILD := $(BUILD)/unit/sbt
SBT_SEED  ?= 11
# the valid-count width of the build, for the model
SBT_COUNT_BITS := $(shell sed -n 's/^`define BFT_VCOUNT_W //p' rtl/include/bft_defs.vh)
SBT_SRCS  := rtl/common/bft_fifo.v rtl/common/bft_rr_arb.v rtl/common/bft_ffs.v \
             rtl/common/bft_ram_1p.v rtl/common/bft_ram_1r1w.v rtl/sbt/bft_sbt_table.v \
             rtl/sbt/bft_sbt_bad.v rtl/sbt/bft_sbt_erase.v rtl/sbt/bft_sbt_pool.v rtl/sbt/bft_sbt_vix.v \
             rtl/sbt/bft_sbt_badport.v rtl/sbt/bft_sbt.v
SBT_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_common_bind.sv \
             dv/sva/bft_sbt_check.sv dv/sva/bft_sched_check.sv dv/sva/bft_sbt_sched_bind.sv
SBT_SVA += dv/sva/bft_formal_id_owner_check.sv dv/sva/bft_formal_id_owner_bind.sv \
	dv/sva/bft_formal_victim_bound_check.sv dv/sva/bft_formal_victim_bound_bind.sv

.PHONY: unit-sbt
unit-sbt: $(SBT_BUILD)/Vbft_sbt
	$(SBT_BUILD)/Vbft_sbt +verilator+rand+reset+2 +verilator+seed+$(SBT_SEED) $(UNIT_TEST)

$(SBT_BUILD)/Vbft_sbt: $(SBT_SRCS) $(SBT_SVA) dv/unit/sbt/tb_sbt.cpp rtl/include/bft_defs.vh \
                       rtl/sbt/bft_sbt_defs.vh rtl/sbt/bft_sbt_rank.vh
	@mkdir -p $(SBT_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include +incdir+rtl/sbt --top-module bft_sbt \
	  -GCLOSE_SHIFT=8 -GAGE_T1=8 -GAGE_T2=32 -GAGE_T3=128 \
	  --Mdir $(SBT_BUILD)/obj -o ../Vbft_sbt -CFLAGS "-O2 -DSBT_COUNT_BITS=$(SBT_COUNT_BITS)" \
	  $(SBT_SRCS) $(SBT_SVA) dv/unit/sbt/tb_sbt.cpp
