# Config unit testbench
CFG_BUILD := $(BUILD)/unit/cfg
CFG_SEED  ?= 11
CFG_SRCS  := rtl/common/bft_fifo.v rtl/common/bft_ffs.v rtl/common/bft_ram_1r1w.v \
             rtl/cfg/bft_cfg_tables.v rtl/cfg/bft_cfg_clean.v \
             rtl/cfg/bft_cfg_snap.v rtl/cfg/bft_cfg_unmap.v rtl/cfg/bft_cfg_extents.v \
             rtl/cfg/bft_cfg_cpl.v rtl/cfg/bft_cfg_epoch.v rtl/cfg/bft_cfg_walk.v \
             rtl/cfg/bft_cfg_ctl.v rtl/cfg/bft_cfg_cap.v rtl/cfg/bft_cfg.v
CFG_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_cfg_check.sv \
             dv/sva/bft_csr_check.sv dv/sva/bft_trim_check.sv dv/sva/bft_common_bind.sv \
             dv/sva/bft_cfg_csr_trim_bind.sv dv/sva/bft_formal_cfg_check.sv \
             dv/sva/bft_formal_cfg_bind.sv

.PHONY: unit-cfg
unit-cfg: $(CFG_BUILD)/Vbft_cfg
	$(CFG_BUILD)/Vbft_cfg +verilator+rand+reset+2 +verilator+seed+$(CFG_SEED) --seed=$(CFG_SEED) \
	  $(if $(UNIT_TEST),+test=$(UNIT_TEST))

$(CFG_BUILD)/Vbft_cfg: $(CFG_SRCS) $(CFG_SVA) dv/unit/cfg/tb_cfg.cpp rtl/include/bft_defs.vh \
    rtl/include/bft_cfg_states.vh
	@mkdir -p $(CFG_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  --public-flat-rw -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include --top-module bft_cfg \
	  --Mdir $(CFG_BUILD)/obj -o ../Vbft_cfg -CFLAGS -O2 \
	  $(CFG_SRCS) $(CFG_SVA) dv/unit/cfg/tb_cfg.cpp
