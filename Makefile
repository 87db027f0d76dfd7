BUILD ?= build
JOBS ?= 4
PYTHON ?= /usr/bin/python3

TOP := hsb_top
RTL_F := rtl/hsb.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

G_large :=
G_small := -GSQ_ENTRIES=32 -GSB_ENTRIES=16 -GLOAD_PORTS=1 -GCOMMIT_WIDTH=1 \
	-GL1_SETS=64 -GMSHRS=8 -GGROUP_LINES=8

BUILDS := large small

# unit testbench parameters
G_sb_large :=
G_sb_small := -GSB_ENTRIES=16 -GCOMMIT_WIDTH=1 -GLOAD_PORTS=1 -GGROUP_LINES=8
G_grp_large :=
G_grp_small := -GSB_ENTRIES=16 -GL1_SETS=64 -GGROUP_LINES=8

# build parameters seen by the top-level testbench
T_large :=
T_small := -CFLAGS -DHSB_SMALL_BUILD

D_sb_large :=
D_sb_small := -CFLAGS -DSB_ENTRIES=16 -CFLAGS -DCOMMIT_WIDTH=1 -CFLAGS -DLOAD_PORTS=1 \
	-CFLAGS -DGROUP_LINES=8

# build parameters seen by the unit testbenches
D_large :=
D_small := -CFLAGS -DTB_SQ_ENTRIES=32 -CFLAGS -DTB_SB_ENTRIES=16 -CFLAGS -DTB_LOAD_PORTS=1 \
	-CFLAGS -DTB_COMMIT_WIDTH=1 -CFLAGS -DTB_L1_SETS=64 -CFLAGS -DTB_MSHRS=8 \
	-CFLAGS -DTB_GROUP_LINES=8

VERILATOR := verilator
VFLAGS := -Wall -Irtl rtl/lint.vlt
VTB_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Irtl \
	-CFLAGS -O1 -CFLAGS -std=c++17

.PHONY: all lint elab test coverage formal mutants model model-ranks synth pnr pnr-report netlist-test \
	netlist-reset clean

all: lint elab test

# lint

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only $(VFLAGS) -f $(RTL_F) --top-module $(TOP) $(G_$*)
	$(VERILATOR) --lint-only --assert -Wall -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
		-Wno-UNUSEDPARAM -Irtl rtl/lint.vlt -f $(RTL_F) $(CHECKERS) \
		--top-module $(TOP) $(G_$*)
	slang -q -f $(RTL_F) --top $(TOP) $(G_$*)

# elaboration

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab-$*.log -p "read_slang -f $(RTL_F) --top $(TOP) --unroll-limit=100000 $(G_$*); \
		hierarchy -check -top $(TOP); proc; flatten; opt_clean; check -assert; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# simulation

UNIT_TESTS := sb grp
UNIT_BINS := $(foreach u,$(UNIT_TESTS),$(foreach b,$(BUILDS),$(BUILD)/$(u)-$(b)/tb_$(u)))
TOP_BINS := $(foreach b,$(BUILDS),$(BUILD)/top-$(b)/hsb_tb)
TOP_RUN = $(BUILD)/top-$(1)/hsb_tb +verilator+rand+reset+2 --jobs $(JOBS) \
	--known dv/tests/cases/known_failures.txt --log $(BUILD)/top-$(1)/logs

test: $(UNIT_BINS) $(TOP_BINS)
	rm -rf $(foreach b,$(BUILDS),$(BUILD)/top-$(b)/logs)
	$(PYTHON) dv/run_tests.py $(UNIT_BINS) $(foreach b,$(BUILDS),"$(call TOP_RUN,$(b))")

$(BUILD)/sb-%/tb_sb: rtl/*.v rtl/*.vh dv/unit/sb/* dv/checkers/hsb_sb_checker.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VTB_FLAGS) --top-module hsb_sb $(G_sb_$*) $(D_sb_$*) -Mdir $(@D) -o tb_sb \
		rtl/hsb_sb*.v dv/checkers/hsb_sb_checker.sv $(wildcard dv/unit/sb/*.cpp)

$(BUILD)/grp-%/tb_grp: rtl/*.v rtl/*.vh dv/unit/grp/* dv/checkers/hsb_grp_checker.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VTB_FLAGS) --top-module hsb_grp $(G_grp_$*) $(D_$*) -Mdir $(@D) -o tb_grp \
		rtl/hsb_grp*.v dv/checkers/hsb_grp_checker.sv $(wildcard dv/unit/grp/*.cpp)

# the large build carries line and cover-point coverage for make coverage
COV_large := --coverage-line --coverage-user
COV_small :=

$(BUILD)/top-%/hsb_tb: rtl/*.v rtl/*.vh dv/tb/* $(CHECKERS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VTB_FLAGS) $(COV_$*) --top-module $(TOP) $(G_$*) $(T_$*) -Mdir $(@D) -o hsb_tb \
		--x-assign unique --x-initial unique \
		-f $(RTL_F) $(CHECKERS) $(wildcard dv/tb/*.cpp)

# coverage of the large build's top-level tests, read from the data that make test leaves

COV_DIR = $(BUILD)/coverage
COV_DATA = $(wildcard $(BUILD)/top-large/logs/*.dat)

coverage:
	@test -n "$(COV_DATA)" || { echo "no coverage data: run make test first"; exit 1; }
	rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
	verilator_coverage --write $(COV_DIR)/coverage.dat $(COV_DATA)
	verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/coverage.dat
	$(PYTHON) dv/coverage/report.py $(COV_DIR)/coverage.dat --exclude dv/coverage/exclusions.txt \
		--known dv/coverage/known_misses.txt --checkers dv/checkers

# proofs at small sizes, each a sby file in dv/formal with an optional task after a dash

FORMAL_PROOFS := sb-rank l1 sb-size sb-epoch sb-held sb-live grp sq mshr_obq cfg l1_repl snp mshr l1_keep
FORMAL_DIR = $(abspath $(BUILD))/formal

formal:
	@mkdir -p $(FORMAL_DIR)
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_PROOFS))

formal-%:
	@echo "proof $*"
	@cd dv/formal && sby -f -d $(FORMAL_DIR)/$* $(firstword $(subst -, ,$*)).sby \
		$(word 2,$(subst -, ,$*)) > /dev/null || \
		{ grep -E "summary|DONE|ERROR" $(FORMAL_DIR)/$*/logfile.txt; exit 1; }
	@grep -E "DONE|Elapsed clock" $(FORMAL_DIR)/$*/logfile.txt

# mutants
MUTANT_UNITS ?= sq fwd sb grp l1 mshr snp cfg
MUTANT_PARALLEL ?= $(JOBS)

# mutant builds keep every module in its own small files, so that with ccache a
# mutant recompiles only the files of the module it changed
MUTANT_VERILATOR := $(VERILATOR) -fno-inline -fno-dfg --output-groups 0 --output-split 3000 \
	--output-split-cfuncs 3000

mutants:
	$(PYTHON) dv/mutants/run.py --units $(MUTANT_UNITS) --work $(BUILD)/mutants \
		--jobs $(JOBS) --parallel $(MUTANT_PARALLEL) --verilator "$(MUTANT_VERILATOR)"

# protocol models, outside ci

RUMUR := rumur --threads 2 --pack-state off --deadlock-detection stuck
MODEL_DIR = $(BUILD)/model

# the checker grows its state set without limit and stops with "out of memory"
# when an allocation fails, so its address space is capped (in KB)
MODEL_MEMORY ?= 8388608

# one configuration: the model with its constants edited, then the checker
define model_build
	sed $(3) dv/model/$(2) > $(MODEL_DIR)/$(1).m
	$(RUMUR) $(MODEL_DIR)/$(1).m -o $(MODEL_DIR)/$(1).c
	cc -O2 -mcx16 -o $(MODEL_DIR)/$(1) $(MODEL_DIR)/$(1).c -lpthread
endef

define model_pass
	$(call model_build,$(1),$(2),$(3))
	ulimit -v $(MODEL_MEMORY); $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log
	grep -q "No error found" $(MODEL_DIR)/$(1).log
endef

# a counterexample run passes when the checker stops with the expected message
define model_fail
	$(call model_build,$(1),$(2),$(3))
	ulimit -v $(MODEL_MEMORY); ! $(MODEL_DIR)/$(1) > $(MODEL_DIR)/$(1).log
	grep -q "$(4)" $(MODEL_DIR)/$(1).log
endef

FOUR_LINES := -e 's/^  LINES: 3;/  LINES: 4;/' -e 's/^  FILTER_WAYS: 1;/  FILTER_WAYS: 2;/'
DIRTY_START := -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  LINES: 3;/  LINES: 5;/' \
	-e 's/^  FILTER_WAYS: 1;/  FILTER_WAYS: 3;/' -e 's/^  BUDGET: 1;/  BUDGET: 2;/' \
	-e 's/^  LOAD_LINES: 1;/  LOAD_LINES: 5;/' -e 's/^  GROUPS: true;/  GROUPS: false;/' \
	-e 's/^  EVICTIONS: false;/  EVICTIONS: true;/' -e 's/^  DIRTY_LINES: 0;/  DIRTY_LINES: 4;/'
TAKEN_START := -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  EVICTIONS: false;/  EVICTIONS: true;/' \
	-e 's/^  DIRTY_LINES: 0;/  DIRTY_LINES: 1;/'
WALK_START := -e 's/^  DIRTY_START: false;/  DIRTY_START: true;/' \
	-e 's/^  GROUPS: true;/  GROUPS: false;/'
NO_LIVENESS := -e '/^liveness/,$$d'
FOUR_RANKS := -e 's/^  LINES: 3;/  LINES: 4;/' -e 's/^  FILTER_SETS: 2;/  FILTER_SETS: 4;/' \
	-e 's/^  CROSSED_ADDRESSES: false;/  CROSSED_ADDRESSES: true;/'
DIRTY_GROUP := -e 's/^  DIRTY_START: false;/  DIRTY_START: true;/'
NEW_EPOCH := -e 's/^  DIRTY_START: false;/  DIRTY_START: true;/' -e 's/^  GROUPS: true;/  GROUPS: false;/' \
	-e 's/^  NEW_GROUP: false;/  NEW_GROUP: true;/'

model:
	@mkdir -p $(MODEL_DIR)
	$(call model_pass,protocol,hsb_protocol.m,-e '')
	$(call model_pass,protocol_race,hsb_protocol.m,$(FOUR_LINES) -e 's/^  CORES: 3;/  CORES: 2;/' \
		-e 's/^  LOCK_WAITS_FOR_LINE: true;/  LOCK_WAITS_FOR_LINE: false;/')
	$(call model_pass,protocol_dirty,hsb_protocol.m,$(DIRTY_START))
	$(call model_fail,protocol_dirty_old,hsb_protocol.m,$(DIRTY_START) \
		-e 's/^  FILL_WAITS_FOR_BUFFER: false;/  FILL_WAITS_FOR_BUFFER: true;/',deadlock)
	$(call model_pass,protocol_taken,hsb_protocol.m,$(TAKEN_START))
	$(call model_fail,protocol_taken_old,hsb_protocol.m,$(TAKEN_START) \
		-e 's/^  BUFFER_ANSWERS_EVERY_SNOOP: false;/  BUFFER_ANSWERS_EVERY_SNOOP: true;/',memory stale with no dirty copy)
	$(call model_fail,protocol_cap,hsb_protocol.m,$(FOUR_LINES) -e 's/^  CORES: 3;/  CORES: 2;/' \
		-e 's/^  CAP_COUNTS_FILTER_WAYS: false;/  CAP_COUNTS_FILTER_WAYS: true;/',deadlock)
	$(call model_pass,maint,hsb_maint.m,$(NO_LIVENESS))
	$(call model_pass,maint_live,hsb_maint.m,-e 's/^  SNOOPS: 2;/  SNOOPS: 1;/')
	$(call model_pass,maint_latency,hsb_maint.m,-e 's/^  SNOOPS: 2;/  SNOOPS: 0;/' \
		-e 's/^  CHECK_SNOOP_BOUND: false;/  CHECK_SNOOP_BOUND: true;/' \
		-e 's/^  WALK: true;/  WALK: false;/' $(NO_LIVENESS))
	$(call model_pass,maint_walk,hsb_maint.m,$(WALK_START))
	$(call model_pass,maint_dirty_group,hsb_maint.m,$(DIRTY_GROUP))
	$(call model_pass,maint_new_epoch,hsb_maint.m,$(NEW_EPOCH))
	$(call model_fail,maint_walk_old,hsb_maint.m,$(WALK_START) \
		-e 's/^  WALK_WAITS_IN_PIPELINE: false;/  WALK_WAITS_IN_PIPELINE: true;/',liveness property)
	$(call model_fail,maint_slot,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  FILL_TAKES_TWO_SLOTS: true;/  FILL_TAKES_TWO_SLOTS: false;/',op acts on a stale tag)
	$(call model_fail,maint_no_exception,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  EXCEPTION_FILL: true;/  EXCEPTION_FILL: false;/',ordered fill has no way)
	$(call model_fail,maint_walk_takes_locked,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  WALK_PASSES_OVER: true;/  WALK_PASSES_OVER: false;/',walk evicts a locked or pinned line)
	$(call model_fail,maint_no_pass_revisit,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  REVISIT_PASSED: true;/  REVISIT_PASSED: false;/',valid line in the disabled way after done)
	$(call model_fail,maint_no_fill_revisit,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  REVISIT_FILLED: true;/  REVISIT_FILLED: false;/',valid line in the disabled way after done)
	$(call model_fail,maint_early_done,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  DONE_WAITS_FOR_DRAIN: true;/  DONE_WAITS_FOR_DRAIN: false;/',valid line in the disabled way after done)
	$(call model_fail,maint_upgrade_pin,hsb_maint.m,$(NO_LIVENESS) \
		-e 's/^  UPGRADE_DATA_KEEPS_PIN: false;/  UPGRADE_DATA_KEEPS_PIN: true;/',fill takes the way being disabled)
	$(call model_fail,maint_revisit_passes,hsb_maint.m,$(NEW_EPOCH) \
		-e 's/^  REVISIT_PASSES_OVER: false;/  REVISIT_PASSES_OVER: true;/',liveness property)
	$(call model_pass,protocol_ranks,hsb_protocol.m,$(FOUR_RANKS))
	@grep -H "states, [0-9]* rules fired" $(MODEL_DIR)/*.log

# the four-rank configuration alone, which runs for up to two hours
model-ranks:
	@mkdir -p $(MODEL_DIR)
	$(call model_pass,protocol_ranks,hsb_protocol.m,$(FOUR_RANKS))
	@grep -H "states, [0-9]* rules fired" $(MODEL_DIR)/protocol_ranks.log

# synthesis and timing, outside ci

SYN_BUILD ?= large
SYN_UNIT ?=
SYN_WORK = $(abspath $(BUILD))/flow
SYN_NAME = hsb_$(SYN_BUILD)$(if $(SYN_UNIT),_$(SYN_UNIT))
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_NAME)/base
SYN_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK) HSB_BUILD=$(SYN_BUILD) HSB_UNIT=$(SYN_UNIT)

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	rm -f $(SYN_REPORTS)/hsb_summary.txt
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl
	$(PYTHON) syn/report.py $(SYN_REPORTS)/hsb_summary.txt

# layout of one run at a time, outside ci

# every run, smallest first
PNR_UNITS := mshr_arb cfg l1_guard fwd sb_line l1_repl snp mshr_alloc l1_tags l1_walk l1_pipe \
	mshr_ret mshr_obq mshr_wb sq l1_state l1_data sb_read grp mshr_entries sb_forward sb_search \
	mshr sb
PNR_UNIT ?= $(PNR_UNITS)
PNR_NAMES = $(addprefix hsb_pnr_,$(PNR_UNIT))
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(SYN_WORK) HSB_BUILD=pnr NUM_CORES=$(JOBS)

# a run whose flow fails is still reported, and the next run still starts
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	@status=0; \
	for unit in $(PNR_UNIT); do \
		$(PNR_FLOW) HSB_UNIT=$$unit finish && \
		$(PNR_FLOW) HSB_UNIT=$$unit run RUN_SCRIPT=$(CURDIR)/syn/layout.tcl \
			RUN_LOG_NAME_STEM=7_hsb_layout || status=1; \
	done; \
	$(PYTHON) syn/pnr_report.py $(SYN_WORK) $(PNR_NAMES) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) syn/pnr_report.py $(SYN_WORK) $(PNR_NAMES)

# gate-level checks of the small build, outside ci

NETLIST = $(SYN_WORK)/results/asap7/hsb_small/base/1_2_yosys.v
NETLIST_DIR = $(BUILD)/netlist
NETLIST_MACROS := $(wildcard dv/netlist/fakeram7_*.v)
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)

# a stale netlist fails rather than passing for the rtl it was not made from
$(NETLIST): rtl/*.v rtl/*.vh syn/config.mk
	@echo "no netlist at $@, or one older than the rtl: run make synth SYN_BUILD=small first"; exit 1

# verilator takes no UDP tables, so its cell models are written by yosys from the
# same Liberty files that mapped the netlist
$(NETLIST_DIR)/cells.v: $(CELL_LIBS)
	@mkdir -p $(@D)
	yosys -q -p "read_liberty -ignore_miss_func $(CELL_LIBS); write_verilog -noattr $@"

# one unit's netlist in place of its rtl in the small build of the top-level testbench
NETLIST_UNITS := cfg fwd snp grp sq mshr l1 sb
NETLIST_UNIT ?= $(NETLIST_UNITS)
UNIT_NETLIST = $(SYN_WORK)/results/asap7/hsb_small_$(1)/base/1_2_yosys.v

NETLIST_TEST_cfg := firmware_way_disable
NETLIST_TEST_fwd := random_mixed_3
NETLIST_TEST_snp := dr2_park_full
NETLIST_TEST_grp := random_mixed_2
NETLIST_TEST_sq := random_mixed_1
NETLIST_TEST_mshr := fill_no_wb_buffer
NETLIST_TEST_l1 := way_disable_locked
NETLIST_TEST_sb := abc_pattern

# checkers bound inside the unit or reading its internal nets
NETLIST_SKIP_cfg := hsb_cfg_checker hsb_l1_checker
NETLIST_SKIP_l1 := hsb_l1_checker hsb_snp_answer_checker
netlist_skip = $(or $(NETLIST_SKIP_$(1)),hsb_$(1)_checker)
netlist_checkers = $(filter-out $(patsubst %,dv/checkers/%.sv,$(call netlist_skip,$(1))),$(CHECKERS))

# the flow's synthesis step alone, as make synth SYN_BUILD=small SYN_UNIT=<unit> runs it
$(SYN_WORK)/results/asap7/hsb_small_%/base/1_2_yosys.v: rtl/*.v rtl/*.vh syn/config.mk
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow"; exit 1; }
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) \
		HSB_BUILD=small HSB_UNIT=$* synth

# The netlist module keeps the unit's name but has no parameters, so the
# overrides in hsb_top only warn (PINNOTFOUND). A port that is missing or of
# another width fails the build instead. The rtl file of every module that the
# netlist defines is left out, with the suffix that slang adds to a submodule
# name removed first.
.SECONDEXPANSION:
$(NETLIST_DIR)/%/Vhsb_top.mk: $$(call UNIT_NETLIST,$$*) $(NETLIST_DIR)/cells.v $(NETLIST_MACROS) rtl/*.v \
		rtl/*.vh dv/tb/* $(CHECKERS)
	@mkdir -p $(@D)
	sed -n 's|^module \\\?\([a-z0-9_]*\).*|rtl/\1.v|p' $< > $(@D)/netlist_files.txt
	grep -v -x -F -f $(@D)/netlist_files.txt $(RTL_F) > $(@D)/rtl.f
	$(VERILATOR) $(filter-out --build,$(VTB_FLAGS)) --top-module $(TOP) $(G_small) $(T_small) -Mdir $(@D) \
		-o hsb_tb --x-assign unique --x-initial unique -Wno-lint -Wno-style -Wwarn-PINNOTFOUND \
		-Werror-WIDTHTRUNC -Werror-WIDTHEXPAND \
		$(NETLIST_DIR)/cells.v $(NETLIST_MACROS) -f $(@D)/rtl.f $< $(call netlist_checkers,$*) \
		$(wildcard dv/tb/*.cpp) > $(@D)/convert.log 2>&1 || { tail -30 $(@D)/convert.log; exit 1; }
	! grep "%Warning-PINNOTFOUND" $(@D)/convert.log | grep -v "Parameter not found"
	grep "Walltime" $(@D)/convert.log

.PRECIOUS: $(NETLIST_DIR)/%/Vhsb_top.mk

# the c++ build is a target of its own, so that one unit can compile while the
# next one converts
$(NETLIST_DIR)/%/hsb_tb: $(NETLIST_DIR)/%/Vhsb_top.mk
	$(MAKE) -C $(@D) -f Vhsb_top.mk -j $(JOBS) > $(@D)/compile.log 2>&1 || { tail -30 $(@D)/compile.log; exit 1; }

netlist-test:
	@failed=""; \
	for unit in $(NETLIST_UNIT); do \
		$(MAKE) --no-print-directory netlist-unit-$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "netlist-test failed:$$failed"; exit 1; }

netlist-unit-%: $(NETLIST_DIR)/%/hsb_tb
	@test -n "$(NETLIST_TEST_$*)" || { echo "no test named for $*"; exit 1; }
	@echo "u_$*: netlist of hsb_small_$*, test $(NETLIST_TEST_$*), checkers left out: $(call netlist_skip,$*)"
	rm -rf $(NETLIST_DIR)/$*/logs
	$< $(NETLIST_TEST_$*) +verilator+rand+reset+2 --jobs 1 \
		--known dv/tests/cases/known_failures.txt --log $(NETLIST_DIR)/$*/logs

# icarus starts every net and flop at X and uses the platform's cell views
$(NETLIST_DIR)/reset_tb: $(NETLIST) $(NETLIST_MACROS) dv/netlist/hsb_reset_tb.v
	@mkdir -p $(@D)
	iverilog -g2005 -Irtl -o $@ -s hsb_reset_tb dv/netlist/hsb_reset_tb.v $(NETLIST_MACROS) \
		$(NETLIST) $(wildcard $(STDCELL_DIR)/*RVT*.v) $(STDCELL_DIR)/empty.v

netlist-reset: $(NETLIST_DIR)/reset_tb
	vvp -n $< | tee $(NETLIST_DIR)/reset.log
	grep -q "^PASS" $(NETLIST_DIR)/reset.log

clean:
	rm -rf $(BUILD)
