# Register block testbench, including the check of the register header against the RTL
CSR_BUILD := $(BUILD)/unit/csr
CSR_SEED  ?= 11
CSR_SRCS  := rtl/common/bft_fifo.v rtl/csr/bft_csr.v
CSR_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_cfg_check.sv \
             dv/sva/bft_csr_check.sv dv/sva/bft_trim_check.sv dv/sva/bft_common_bind.sv \
             dv/sva/bft_cfg_csr_trim_bind.sv

.PHONY: unit-csr
unit-csr: $(CSR_BUILD)/Vbft_csr
	$(CSR_BUILD)/Vbft_csr +verilator+rand+reset+2 +verilator+seed+$(CSR_SEED) --seed=$(CSR_SEED) \
	  $(if $(UNIT_TEST),+test=$(UNIT_TEST))

$(CSR_BUILD)/Vbft_csr: $(CSR_SRCS) $(CSR_SVA) dv/unit/csr/tb_csr.cpp sw/include/bft_regs.h \
                       rtl/include/bft_defs.vh
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
	  --public-flat-rw -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include --top-module bft_csr \
	  --Mdir $(CSR_BUILD)/obj -o ../Vbft_csr -CFLAGS "-O0 -I$(abspath sw/include)" \
	  $(CSR_SRCS) $(CSR_SVA) dv/unit/csr/tb_csr.cpp
