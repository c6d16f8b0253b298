# Wear-leveling, die-drain and DIE_RETIRE check testbenches
WL_BUILD := $(BUILD)/unit/wl
WL_SEED  ?= 11
WL_SRCS  := rtl/wl/bft_wl_retire.v rtl/wl/bft_wl.v
WL_SVA   := dv/sva/bft_hs_check.sv dv/sva/bft_wl_check.sv
WL_VFLAGS := --cc --exe --build -j 2 -O2 --assert --x-assign unique --x-initial unique \
             -Wno-fatal -Wno-lint -Wno-style +incdir+rtl/include +incdir+rtl/sbt

.PHONY: unit-wl
unit-wl: $(WL_BUILD)/Vbft_wl $(WL_BUILD)/Vbft_wl_retire
	$(WL_BUILD)/Vbft_wl +verilator+rand+reset+2 +verilator+seed+$(WL_SEED) --seed=$(WL_SEED)
	$(WL_BUILD)/Vbft_wl_retire +verilator+rand+reset+2 +verilator+seed+$(WL_SEED) --seed=$(WL_SEED)

$(WL_BUILD)/Vbft_wl: $(WL_SRCS) $(WL_SVA) dv/unit/wl/tb_wl.cpp rtl/include/bft_defs.vh \
                     rtl/sbt/bft_sbt_defs.vh
	@mkdir -p $(WL_BUILD)
	$(VERILATOR) $(WL_VFLAGS) --top-module bft_wl --Mdir $(WL_BUILD)/obj -o ../Vbft_wl -CFLAGS -O0 \
	  $(WL_SRCS) $(WL_SVA) dv/unit/wl/tb_wl.cpp

$(WL_BUILD)/Vbft_wl_retire: rtl/wl/bft_wl_retire.v $(WL_SVA) dv/unit/wl/tb_wl_retire.cpp \
                            rtl/include/bft_defs.vh
	@mkdir -p $(WL_BUILD)
	$(VERILATOR) $(WL_VFLAGS) --top-module bft_wl_retire --Mdir $(WL_BUILD)/obj_retire \
	  -o ../Vbft_wl_retire -CFLAGS -O0 rtl/wl/bft_wl_retire.v $(WL_SVA) dv/unit/wl/tb_wl_retire.cpp
