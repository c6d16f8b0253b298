# Unit testbench of bft_cmd_in; include from the top Makefile or run with make -f
CMD_IN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= build
CMD_IN_BUILD := $(CMD_IN_ROOT)/$(BUILD)/unit/cmd_in
CMD_IN_RTL := $(wildcard $(CMD_IN_ROOT)/rtl/cmd_in/*.v) $(wildcard $(CMD_IN_ROOT)/rtl/common/*.v)
CMD_IN_SVA := $(CMD_IN_ROOT)/dv/sva/bft_hs_check.sv $(CMD_IN_ROOT)/dv/sva/bft_fifo_check.sv \
              $(CMD_IN_ROOT)/dv/sva/bft_cmd_in_check.sv $(CMD_IN_ROOT)/dv/sva/bft_common_bind.sv \
              $(CMD_IN_ROOT)/dv/sva/bft_cmd_in_bind.sv \
              $(CMD_IN_ROOT)/dv/sva/bft_formal_cmd_order_check.sv \
              $(CMD_IN_ROOT)/dv/sva/bft_formal_cmd_order_bind.sv
CMD_IN_TB := $(CMD_IN_ROOT)/dv/unit/cmd_in/tb_cmd_in.cpp

.PHONY: unit-cmd_in
unit-cmd_in: $(CMD_IN_BUILD)/Vbft_cmd_in
	cd $(CMD_IN_BUILD) && ./Vbft_cmd_in +verilator+rand+reset+2 $(if $(UNIT_TEST),+test=$(UNIT_TEST))

$(CMD_IN_BUILD)/Vbft_cmd_in: $(CMD_IN_RTL) $(CMD_IN_SVA) $(CMD_IN_TB) $(CMD_IN_ROOT)/dv/unit/cmd_in/ref_cmd_in.h
	mkdir -p $(CMD_IN_BUILD)
	verilator --cc --exe --build -j 2 -O2 --assert \
	  --x-assign unique --x-initial unique \
	  --top-module bft_cmd_in -Mdir $(CMD_IN_BUILD)/obj \
	  -I$(CMD_IN_ROOT)/rtl/include -I$(CMD_IN_ROOT)/rtl/cmd_in -I$(CMD_IN_ROOT)/rtl/common \
	  -CFLAGS "-O1 -I$(CMD_IN_ROOT)/dv/unit/cmd_in" \
	  $(CMD_IN_RTL) $(CMD_IN_SVA) $(CMD_IN_TB) -o $(CMD_IN_BUILD)/Vbft_cmd_in
