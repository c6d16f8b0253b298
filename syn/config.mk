# OpenROAD flow configuration for Bressay-FTL on ASAP7
export PLATFORM            = asap7
export DESIGN_NAME        ?= bft_top
export DESIGN_NICKNAME    ?= bressay
export SYN_DIR            := $(dir $(lastword $(MAKEFILE_LIST)))
export REPO_DIR           := $(abspath $(SYN_DIR)/..)

export VERILOG_FILES       = $(shell sed -e '/^+/d' -e '/bft_ram_1p.v/d' -e '/bft_ram_1r1w.v/d' \
                               $(REPO_DIR)/rtl/bft.f | sed 's|^|$(REPO_DIR)/|') \
                             $(REPO_DIR)/syn/asap7/bft_ram_1p.v $(REPO_DIR)/syn/asap7/bft_ram_1r1w.v
export VERILOG_INCLUDE_DIRS = $(shell sed -n 's|^+incdir+|$(REPO_DIR)/|p' $(REPO_DIR)/rtl/bft.f)
export SDC_FILE            = $(REPO_DIR)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_HIERARCHICAL ?= 1

export FAKERAMS            = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x34 \
                             fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS     = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(FAKERAMS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export ADDER_MAP_FILE     :=

export CORE_UTILIZATION   ?= 40
export PLACE_DENSITY      ?= 0.55
