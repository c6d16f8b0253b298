# Journal unit testbench
JRNL_BUILD := $(BUILD)/unit/jrnl
JRNL_SRCS  := rtl/common/bft_fifo.v rtl/common/bft_ram_1p.v rtl/common/bft_ram_1r1w.v \
              rtl/jrnl/bft_jrnl_collect.v rtl/jrnl/bft_jrnl_units.v rtl/jrnl/bft_jrnl_reach.v rtl/jrnl/bft_jrnl_fill.v \
              rtl/jrnl/bft_jrnl_rpl_roots.v rtl/jrnl/bft_jrnl_rpl_load.v \
              rtl/jrnl/bft_jrnl_rpl_walk.v rtl/jrnl/bft_jrnl_rpl_snap.v \
              rtl/jrnl/bft_jrnl_rpl_scan.v rtl/jrnl/bft_jrnl_rpl_p2l.v rtl/jrnl/bft_jrnl_replay.v rtl/jrnl/bft_jrnl_restore.v \
              rtl/jrnl/bft_jrnl_ckpt_dirty.v rtl/jrnl/bft_jrnl_ckpt_full.v rtl/jrnl/bft_jrnl_reclaim.v \
              rtl/jrnl/bft_jrnl_ckpt_pages.v \
              rtl/jrnl/bft_jrnl_ckpt_ring.v rtl/jrnl/bft_jrnl_ckpt_snap.v \
              rtl/jrnl/bft_jrnl_ckpt_root.v rtl/jrnl/bft_jrnl_ckpt.v rtl/jrnl/bft_jrnl_ddr_wr.v \
              rtl/common/bft_sb_walk.v rtl/jrnl/bft_jrnl_sumw.v rtl/jrnl/bft_jrnl_sumw_seq.v \
              rtl/jrnl/bft_jrnl.v
JRNL_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_jrnl_check.sv \
              dv/sva/bft_common_bind.sv dv/sva/bft_jrnl_bind.sv \
              dv/sva/bft_jrnl_rpl_p2l_check.sv dv/sva/bft_jrnl_rpl_p2l_bind.sv \
              dv/sva/bft_jrnl_sumw_check.sv dv/sva/bft_jrnl_sumw_bind.sv

.PHONY: unit-jrnl
unit-jrnl: $(JRNL_BUILD)/Vbft_jrnl
	$(JRNL_BUILD)/Vbft_jrnl +verilator+rand+reset+2 $(JRNL_ARGS) $(if $(UNIT_TEST),+test=$(UNIT_TEST))

$(JRNL_BUILD)/Vbft_jrnl: $(JRNL_SRCS) $(JRNL_SVA) dv/unit/jrnl/tb_jrnl.cpp dv/unit/jrnl/tb_jrnl_ckpt.inc \
                         rtl/include/bft_defs.vh
	@mkdir -p $(JRNL_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include +incdir+rtl/sbt --top-module bft_jrnl \
	  --Mdir $(JRNL_BUILD)/obj -o ../Vbft_jrnl -CFLAGS "-O2 -std=c++17" \
	  $(JRNL_SRCS) $(JRNL_SVA) dv/unit/jrnl/tb_jrnl.cpp
