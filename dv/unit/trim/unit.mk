# Trim engine testbench
TRIM_BUILD := $(BUILD)/unit/trim
TRIM_SEED  ?= 11
TRIM_SRCS  := rtl/common/bft_fifo.v rtl/common/bft_skid.v rtl/trim/bft_trim_fence.v rtl/trim/bft_trim.v
TRIM_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_cfg_check.sv \
              dv/sva/bft_csr_check.sv dv/sva/bft_trim_check.sv dv/sva/bft_common_bind.sv \
              dv/sva/bft_cfg_csr_trim_bind.sv

.PHONY: unit-trim
unit-trim: $(TRIM_BUILD)/Vbft_trim
	$(TRIM_BUILD)/Vbft_trim +verilator+rand+reset+2 +verilator+seed+$(TRIM_SEED) --seed=$(TRIM_SEED)

$(TRIM_BUILD)/Vbft_trim: $(TRIM_SRCS) $(TRIM_SVA) dv/unit/trim/tb_trim.cpp rtl/include/bft_defs.vh
	@mkdir -p $(TRIM_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include --top-module bft_trim \
	  --Mdir $(TRIM_BUILD)/obj -o ../Vbft_trim -CFLAGS -O1 \
	  $(TRIM_SRCS) $(TRIM_SVA) dv/unit/trim/tb_trim.cpp
