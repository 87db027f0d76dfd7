HSB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
HSB_BUILD ?= large
HSB_UNIT ?=

export PLATFORM = asap7

# small build parameters of the top and of each unit
HSB_SMALL_top = SQ_ENTRIES 32 SB_ENTRIES 16 LOAD_PORTS 1 COMMIT_WIDTH 1 L1_SETS 64 MSHRS 8 \
	GROUP_LINES 8
HSB_SMALL_sq = SQ_ENTRIES 32 COMMIT_WIDTH 1 LOAD_PORTS 1
HSB_SMALL_fwd = SQ_ENTRIES 32 LOAD_PORTS 1 L1_SETS 64
HSB_SMALL_sb = SB_ENTRIES 16 COMMIT_WIDTH 1 LOAD_PORTS 1 GROUP_LINES 8
HSB_SMALL_grp = SB_ENTRIES 16 L1_SETS 64 GROUP_LINES 8
HSB_SMALL_l1 = LOAD_PORTS 1 L1_SETS 64 MSHRS 8 GROUP_LINES 8
HSB_SMALL_mshr = LOAD_PORTS 1 MSHRS 8 GROUP_LINES 8
HSB_SMALL_snp = GROUP_LINES 8
HSB_SMALL_cfg = $(HSB_SMALL_top)

# whole block, or one unit; the unit defaults are the large build
ifeq ($(HSB_UNIT),)
export DESIGN_NAME = hsb_top
export DESIGN_NICKNAME = hsb_$(HSB_BUILD)
HSB_PART = top
else
export DESIGN_NAME = hsb_$(HSB_UNIT)
export DESIGN_NICKNAME = hsb_$(HSB_BUILD)_$(HSB_UNIT)
HSB_PART = $(HSB_UNIT)
endif

export VERILOG_FILES := $(addprefix $(HSB_ROOT)/,$(filter %.v,$(shell cat $(HSB_ROOT)/rtl/hsb.f)))
export VERILOG_INCLUDE_DIRS = $(HSB_ROOT)/rtl
export VERILOG_DEFINES = -D HSB_ASAP7_MACROS
export SDC_FILE = $(HSB_ROOT)/syn/constraints.sdc

# layout runs: full size below about 40,000 cells, otherwise reduced depths
# that keep every width, lane and port count of the large build
HSB_PNR_cfg =
HSB_PNR_fwd =
HSB_PNR_snp =
HSB_PNR_grp = SB_ENTRIES 16
HSB_PNR_mshr = MSHRS 4 WB_BUFFERS 2
HSB_PNR_sq = SQ_ENTRIES 16
HSB_PNR_sb = SB_ENTRIES 4 GROUP_LINES 2
HSB_PNR_l1 = L1_SETS 64

ifeq ($(HSB_BUILD),small)
export VERILOG_TOP_PARAMS = $(HSB_SMALL_$(HSB_PART))
endif
ifeq ($(HSB_BUILD),pnr)
export VERILOG_TOP_PARAMS = $(HSB_PNR_$(HSB_PART))
endif

# front end and mapping
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = --unroll-limit=100000
export SYNTH_ARGS = -noabc
# the speed script of ABC had not mapped the SB after half an hour, so the
# block is mapped with the area script, which keeps the buffering and sizing
# steps of the speed script
export ABC_AREA = 1

# units stay whole so that cells and area can be given by unit
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

# macros of the data banks and tag copies
HSB_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach m,$(HSB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(HSB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# slow corner for mapping, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export CORE_UTILIZATION = 40
# hsb_fwd has 1,600 pins on about 3,700 cells, and at 40 percent its die edge
# holds only 1,492 pin positions, so its die is sized for the pins
ifeq ($(HSB_BUILD)$(HSB_UNIT),pnrfwd)
export CORE_UTILIZATION = 30
endif
export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
