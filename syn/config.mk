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

# layout runs: full size up to about 50,000 cells, otherwise reduced depths
# that keep every width, lane and port count of the large build
HSB_PNR_cfg =
HSB_PNR_fwd =
HSB_PNR_snp =
HSB_PNR_grp = SB_ENTRIES 16
HSB_PNR_sq = SQ_ENTRIES 16
HSB_PNR_sb = SB_ENTRIES 4 GROUP_LINES 2
HSB_PNR_mshr = MSHRS 4 WB_BUFFERS 4 OBQ_LINES 4

# submodules of hsb_sb, hsb_l1 and hsb_mshr alone, with the parameters that
# their parent passes in the large build
HSB_PNR_sb_line =
HSB_PNR_sb_read =
HSB_PNR_sb_forward =
HSB_PNR_sb_search = SB_ENTRIES 16
HSB_PNR_l1_pipe =
HSB_PNR_l1_walk =
HSB_PNR_l1_state =
HSB_PNR_l1_repl =
HSB_PNR_l1_guard =
HSB_PNR_l1_data =
HSB_PNR_l1_tags =
HSB_PNR_mshr_entries =
HSB_PNR_mshr_alloc =
HSB_PNR_mshr_wb =
HSB_PNR_mshr_ret =
HSB_PNR_mshr_obq = LINES 6
# the request arbiter is the widest of the three in hsb_mshr
HSB_PNR_mshr_arb = COUNT 24 INDEX_BITS 5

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

# runs whose pins do not fit the edge of a die at 40 percent. A pin takes two
# tracks (0.096 um) of the edge, and these dies keep a quarter of their edge
# spare, so the cells fill only a few percent of the larger runs.
HSB_UTIL_fwd = 30
HSB_UTIL_l1_state = 25
HSB_UTIL_grp = 8
HSB_UTIL_l1_walk = 6
HSB_UTIL_mshr_entries = 6
HSB_UTIL_sb_search = 4.8
HSB_UTIL_l1_pipe = 3.8
HSB_UTIL_mshr_ret = 2
HSB_UTIL_sb_read = 1.3
HSB_UTIL_sb_forward = 1.2
ifeq ($(HSB_BUILD),pnr)
ifneq ($(HSB_UTIL_$(HSB_PART)),)
export CORE_UTILIZATION = $(HSB_UTIL_$(HSB_PART))
endif
endif


# hold repair may insert more buffers than the flow's default cap
# (syn/hold_repair.tcl)
ifeq ($(HSB_BUILD),pnr)
export PRE_CTS_TCL = $(HSB_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HSB_ROOT)/syn/hold_repair.tcl
endif

export PLACE_DENSITY = 0.50
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
