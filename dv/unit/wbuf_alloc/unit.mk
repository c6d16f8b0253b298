# Write-buffer and allocator unit test: make -f dv/unit/wbuf_alloc/unit.mk unit-wbuf_alloc
WBUF_ALLOC_DIR   := dv/unit/wbuf_alloc
WBUF_ALLOC_BUILD := $(BUILD)/unit/wbuf_alloc
WBUF_ALLOC_RTL   := $(wildcard rtl/common/*.v) $(wildcard rtl/wbuf/*.v) $(wildcard rtl/alloc/*.v)
WBUF_ALLOC_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_fifo_check.sv dv/sva/bft_common_bind.sv \
                    dv/sva/bft_wbuf_check.sv dv/sva/bft_alloc_check.sv dv/sva/bft_wbuf_alloc_bind.sv
WBUF_ALLOC_SVA += dv/sva/bft_formal_id_owner_check.sv dv/sva/bft_formal_id_owner_bind.sv
WBUF_ALLOC_BIN   := $(WBUF_ALLOC_BUILD)/Vtb_wbuf_alloc

$(WBUF_ALLOC_BIN): $(WBUF_ALLOC_RTL) $(WBUF_ALLOC_SVA) rtl/include/bft_defs.vh $(WBUF_ALLOC_DIR)/tb_wbuf_alloc.sv \
                   $(WBUF_ALLOC_DIR)/tb_wbuf_alloc.cpp
	@mkdir -p $(WBUF_ALLOC_BUILD)
	verilator --cc --exe --build -j 2 -O1 --assert -Wno-fatal -Wno-DECLFILENAME \
	  --x-assign unique --x-initial unique \
	  +incdir+rtl/include --top-module tb_wbuf_alloc -Mdir $(WBUF_ALLOC_BUILD) \
	  -CFLAGS -O2 $(WBUF_ALLOC_RTL) $(WBUF_ALLOC_SVA) $(WBUF_ALLOC_DIR)/tb_wbuf_alloc.sv \
	  $(WBUF_ALLOC_DIR)/tb_wbuf_alloc.cpp

.PHONY: unit-wbuf_alloc
unit-wbuf_alloc: $(WBUF_ALLOC_BIN)
	$(WBUF_ALLOC_BIN) +verilator+rand+reset+2 +verilator+seed+7 $(UNIT_TEST)
