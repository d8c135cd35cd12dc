# =============================================================================
# Makefile : lint, tests, elaboration, synthesis and CI of Oiapoque-ROC
# =============================================================================

SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
MAKEFLAGS += --output-sync=target --no-print-directory

BUILD        ?= build
KNOWN_ISSUES ?= doc/known_issues.rst
TEST_TIMEOUT ?= 600
PYTHON       ?= python3

include tools/tools.mk

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

BUILDS     := $(sort $(basename $(notdir $(wildcard rtl/builds/*.f))))
UNIT_LISTS := $(wildcard rtl/common/common.f rtl/eoc/eoc.f rtl/matrix/matrix.f \
                rtl/periphery/sorter.f rtl/periphery/trigger.f rtl/periphery/framer.f rtl/control/control.f \
                rtl/seu/seu.f)

list_sources = $(shell sed -e 's@//.*@@' $(1) | grep -v '^ *[-+]' | grep . || true)

# The whole design with oq_top, or else every unit list with
# each of its modules as a top
DESIGN_LIST ?= rtl/oq.f
ifneq ($(wildcard $(DESIGN_LIST)),)
DESIGN_LISTS := $(if $(shell grep -l 'pkg\.f' $(DESIGN_LIST)),,rtl/pkg/pkg.f) $(DESIGN_LIST)
DESIGN_TOPS  := oq_top
else
DESIGN_LISTS := rtl/pkg/pkg.f $(UNIT_LISTS)
DESIGN_TOPS  := $(shell sed -n 's/^ *module \([A-Za-z0-9_]*\).*/\1/p' \
                  $(foreach list,$(UNIT_LISTS),$(call list_sources,$(list))))
endif

design_files = -f rtl/builds/$(1).f $(addprefix -f ,$(DESIGN_LISTS))

.PHONY: ci lint test elab formal formal-all mutants coverage synth-unit synth synth-top synth-column synth-summary pnr pnr-report equivalence equivalence-reference equivalence-part netlist-test netlist-reset netlist-smoke netlist-upset print-tools versions clean FORCE

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

# Verilator takes the whole design through its full conversion, which grows
# with the pixel count, so it lints oq_top whole on the small builds only. On
# the others it lints each module that oq_top instantiates as a top of its own,
# and slang reads the whole design.
VERILATOR_WHOLE ?= m32
TOP_CHILDREN    := $(if $(filter oq_top,$(DESIGN_TOPS)), \
                     $(shell sed -nE 's/^ *(oq_[A-Za-z0-9_]+) *(\#|u_).*/\1/p' rtl/top/oq_top.sv | sort -u))
verilator_tops   = $(if $(filter oq_top,$(DESIGN_TOPS)), \
                     $(if $(filter $(1),$(VERILATOR_WHOLE)),oq_top,$(TOP_CHILDREN)),$(DESIGN_TOPS))

# The 512 x 512 build runs one generate loop per pixel, past slang's default
# step limit
SLANG_LIMITS := --max-generate-steps 4194304

lint: $(addprefix lint-,$(BUILDS))

lint-%: FORCE
	@echo "lint $*: Verilator on $(words $(call verilator_tops,$*)) tops, slang on $(words $(DESIGN_TOPS))"
	@for top in $(call verilator_tops,$*); do \
	  verilator --lint-only --quiet -Wall lint/waivers.vlt --top-module $$top $(call design_files,$*); \
	done
	slang -Werror --quiet $(SLANG_LIMITS) $(addprefix --top ,$(DESIGN_TOPS)) $(call design_files,$*)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# A test.mk registers each test with TESTS += NAME and these variables:
#
#   NAME_FILES    file lists and sources, read after the build's defines
#   NAME_TOP      testbench top
#   NAME_SEEDS    seeds, one run each
#   NAME_DUT      module that starts from a random state drawn from the seed
#   NAME_BUILD    build of rtl/builds (default)
#   NAME_ARGS     plusargs of every run
#   NAME_TIMEOUT  CPU-time limit of one run in seconds (TEST_TIMEOUT), and
#                 five times that of wall time
#   NAME_SLOTS    memory slots that one run holds (optional)
#   NAME_SIM      simulator or verilator (optional, see below)
#   NAME_VERILATOR_HIER  hierarchical blocks of its Verilator model of oq_top
#                 (VERILATOR_HIER unless set, none when set empty)
#
# The simulator compiles the design on every run, because it keeps no
# compiled model of a DUT that starts from a random state. Verilator compiles
# one model per build, top and file set, and every test and seed of that
# model runs from it, with the seed, the random start and the plusargs given
# at run time. A test runs in the simulator unless NAME_SIM names Verilator
# or it is a top-level test of a build in VERILATOR_BUILDS, and SIM=verilator
# or SIM=simulator on the command line runs every selected test in that one.
#
# The simulator loads the default build for five to seven minutes on every
# run and did not load the 512 x 512 build in twenty, so the top-level tests
# of those builds run from one Verilator model per build.
TESTS :=

# $(call top_m32_tests,LIST,TIMEOUT): top-level tests of the 32 x 32 build on
# seeds 1 to 3, each LIST entry NAME:WATCHDOG, run as +TEST=NAME with a
# watchdog of WATCHDOG bx cycles
define top_m32_test
TESTS += top_$(1)
top_$(1)_FILES   := rtl/pkg/pkg.f rtl/oq.f dv/top/tb_top.f
top_$(1)_TOP     := tb_top
top_$(1)_SEEDS   := 1 2 3
top_$(1)_DUT     := oq_top
top_$(1)_BUILD   := m32
top_$(1)_ARGS    := +TEST=$(1) +WATCHDOG=$(2)
top_$(1)_TIMEOUT := $(3)
endef

top_m32_tests = $(foreach entry,$(1),$(eval $(call top_m32_test,$(word 1,$(subst :, ,$(entry))),$(word 2,$(subst :, ,$(entry))),$(2))))

include $(wildcard dv/unit/*/test.mk dv/top/*.mk)

# make coverage builds every model with coverage and its cover groups. Its
# 32 x 32 model of oq_top takes every column from a library built without
# coverage, as the full-size models do, so the column's code is measured in
# its unit tests alone. A hierarchical block cannot serve, because Verilator
# 5.052 links none into the 32 x 32 model and keeps a whole oq_column in it
# instead. The cover groups bound into the column stay out of that model.
COVER_FLAGS := --coverage-line --coverage-user
ifneq ($(COVER),)
VERILATOR_OPTIONS += $(COVER_FLAGS)
VERILATOR_HIER    :=
$(foreach test,$(TESTS),$(eval $(test)_FILES += $(if $(filter oq_top,$($(test)_DUT)),dv/cover/cover_top.f,dv/cover/cover.f)))
endif

SIM              ?=
VERILATOR_BUILDS ?= $(filter-out m32,$(BUILDS))

run_test   = $(word 1,$(subst /, ,$(1)))
run_seed   = $(word 2,$(subst /, ,$(1)))
test_files = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))
test_build = $(or $($(1)_BUILD),default)
full_size  = $(and $(filter oq_top,$($(1)_DUT)),$(filter-out m32,$(call test_build,$(1))))
column_top = $(or $(call full_size,$(1)),$(and $(COVER),$(filter oq_top,$($(1)_DUT))))
test_sim   = $(or $(SIM),$($(1)_SIM),$(if $(and $(call full_size,$(1)), \
               $(filter $(call test_build,$(1)),$(VERILATOR_BUILDS))),verilator),simulator)

# Runs start in this order, because make starts its jobs in the order of the
# list: FIRST_TESTS and the other runs of Verilator models, so that every
# model and column library starts at once, each ahead of a run longer than
# any simulator run, then FIRST_SIM_TESTS and the other top-level runs in the
# simulator, and last the unit runs, which take seconds each
FIRST_TESTS     ?= top_peak top_matrix_config_sample top_trigger_latency_buffer top_smoke_m512 \
                   top_smoke_sp2x4 top_smoke_lane1 top_smoke_win1024 top_trigger_target
FIRST_SIM_TESTS ?= top_counter_resets top_upset top_matrix_config top_registers_100k top_mask top_peak_counters
model_tests      = $(foreach test,$(TESTS),$(if $(filter verilator,$(call test_sim,$(test))),$(test)))
TEST_ORDER      := $(foreach test,$(FIRST_TESTS),$(filter $(test),$(TESTS)))
TEST_ORDER      += $(filter-out $(TEST_ORDER),$(model_tests))
TEST_ORDER      += $(foreach test,$(FIRST_SIM_TESTS),$(filter $(test),$(filter-out $(TEST_ORDER),$(TESTS))))
TEST_ORDER      += $(filter top_%,$(filter-out $(TEST_ORDER),$(TESTS)))
TEST_ORDER      += $(filter-out $(TEST_ORDER),$(TESTS))
RUNS            := $(foreach test,$(TEST_ORDER),$(addprefix $(test):,$($(test)_SEEDS)))
RUN_FILES       := $(foreach run,$(RUNS),$(BUILD)/test/$(subst :,/,$(run))/result)

# Top-level runs of the larger builds take several GB each in the simulator,
# so they share HEAVY_SLOTS slots and the 512 x 512 build takes all of them
HEAVY_SLOTS ?= 2
test_slots   = $(or $($(1)_SLOTS),$(if $(filter verilator,$(call test_sim,$(1))),0, \
                 $(if $(call full_size,$(1)),$(if $(filter m512,$(call test_build,$(1))),$(HEAVY_SLOTS),1),0)))

# -----------------------------------------------------------------------------
# Verilator models
# -----------------------------------------------------------------------------

# A model is named by its top, build and file lists. Warnings are left to
# make lint. A run stops with exit code 1 at its first $error or failed
# assertion, before the testbench prints its verdict, because a run that went
# on past one would end with exit code 0.
#
# Models of oq_top on the 32 x 32 build verilate the column as a
# hierarchical block, unless the test sets NAME_VERILATOR_HIER empty, and a
# model without blocks is named apart. The super-pixel cannot be one, because
# the column's assertions read signals inside it, which Verilator does not
# allow across a hierarchical block.
VERILATOR_HIER    ?= dv/common/hierarchy.vlt
VERILATOR_JOBS    ?= 4
VERILATOR_OPT     ?= -O1
SLOW_OPT          ?= -O0
VERILATOR_OPTIONS ?=
VERILATOR_FLAGS    = --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique $(VERILATOR_OPTIONS)
VERILATOR_COMPILE  = verilator --binary $(VERILATOR_FLAGS) -j $(VERILATOR_JOBS) \
                     -MAKEFLAGS OPT_FAST=$(VERILATOR_OPT) -MAKEFLAGS OPT_SLOW=$(SLOW_OPT)
VERILATOR_RUN      = +verilator+rand+reset+2

# Models of oq_top on the full-size builds take every column from one
# library, which Verilator builds from oq_column alone. The testbench is then
# verilated with the library's wrapper in place of each column, so that no
# pass holds the whole matrix. Verilator's --hierarchical mode cannot serve
# here: its first pass elaborates the whole design (5.7 GB on the 256 x 256
# build), and it replaces a parameterized block only when it is given a
# parameter file, hence the empty one. Builds with the same column height
# and super-pixel shape share one library.
#
# The column is compiled at COLUMN_OPT. The design and testbench of the
# builds in MODEL_OPT_BUILDS, whose long tests run from their models, are
# compiled at MODEL_OPT, and those of the other builds, which run short tests
# only, without optimization, which takes less time to compile. C++ files over
# LARGE_CPP_KB are compiled without optimization. The constructors and the
# code that runs once at time 0 (Verilator's __Slow files, a third of the
# default build's C++) are compiled at SLOW_OPT in every model, which took
# 42 % of the CPU time of -O1 on the largest of them.
#
# COLUMN_FLAGS let every station of the column run one shared super-pixel
# function. Without them, wire substitution, the data-flow pass, function
# inlining and lookup tables each leave the names or bit offsets of one
# station in its code, and the library holds a copy of the super-pixel for
# each station, which overflows the instruction cache.
COLUMN_OPT   ?= -O1
COLUMN_FLAGS ?= -fno-gate -fno-dfg -fno-inline-funcs -fno-table
MODEL_OPT    ?= -O1
MODEL_OPT_BUILDS ?= default
LARGE_CPP_KB ?= 4096

build_define = $(or $(shell sed -n 's/.*+define+$(2)=\([0-9]*\).*/\1/p' rtl/builds/$(1).f), \
                 $(shell sed -n 's/^.define $(2) \([0-9]*\).*/\1/p' rtl/pkg/oq_config.svh))
SP_ROWS         := $(shell sed -n 's/.*localparam int SP_ROWS *= *\([0-9]*\);.*/\1/p' rtl/pkg/oq_pkg.sv)
column_stations  = $(shell echo $$(( $(call build_define,$(1),OQ_N_ROWS) / $(SP_ROWS) )))
column_key       = $(call build_define,$(1),OQ_N_ROWS)x$(call build_define,$(1),OQ_SP_COLS)

verilator_hier = $(if $(filter undefined,$(origin $(1)_VERILATOR_HIER)),$(VERILATOR_HIER),$($(1)_VERILATOR_HIER))

model_flat  = $(if $(and $(filter oq_top,$($(1)_DUT)),$(if $(or $(call column_top,$(1)),$(call verilator_hier,$(1))),,flat)),-flat)
model_name  = $($(1)_TOP)-$(call test_build,$(1))-$(subst $(eval) ,.,$(basename $(notdir $($(1)_FILES))))$(call model_flat,$(1))
model_dir   = $(BUILD)/model/$(call model_name,$(1))
model_opt   = $(if $(COVER),$(COVER_OPT),$(if $(filter $(call test_build,$(1)),$(MODEL_OPT_BUILDS)),$(MODEL_OPT),-O0))
column_dir  = $(BUILD)/model/column-$(call column_key,$(call test_build,$(1)))

# $(call column_library,BUILD,DIR): steps of the column library
column_library = \
  verilator --cc $(filter-out $(COVER_FLAGS),$(VERILATOR_FLAGS)) $(COLUMN_FLAGS) --lib-create oq_column_lib --top-module oq_column \
    -GN_STATIONS=$(call column_stations,$(1)) -Mdir $(2) $(call design_files,$(1)) \
  --then make -C $(2) -f Voq_column.mk liboq_column_lib.a -j $(VERILATOR_JOBS) \
    OPT_FAST=$(COLUMN_OPT) OPT_SLOW=$(SLOW_OPT)

# $(call column_model,TEST,DIR,COLUMN_DIR,STATIONS): steps of a full-size
# model of oq_top
column_model = \
  verilator --cc --exe --main $(VERILATOR_FLAGS) --hierarchical-params-file /dev/null \
    --hierarchical-block oq_column,oq_column_lib,N_STATIONS,$(4) -Mdir $(2) -o sim \
    $(3)/oq_column_lib.sv -f rtl/builds/$(call test_build,$(1)).f \
    $(call test_files,$($(1)_FILES)) --top-module $($(1)_TOP) \
  --then $(PYTHON) scripts/testrun.py model-make --dir $(2) --prefix V$($(1)_TOP) \
    --library ../$(notdir $(3))/liboq_column_lib.a --library-makefile Voq_column.mk \
    --library-opt=$(COLUMN_OPT) --library-slow-opt=$(SLOW_OPT) --large-kb $(LARGE_CPP_KB) \
  --then make -C $(2) -f V$($(1)_TOP).mk -j $(call model_jobs,$(1)) \
    OPT_FAST=$(call model_opt,$(1)) OPT_SLOW=$(SLOW_OPT)

# $(call flat_model,TEST,DIR): one verilation and build of any other model
flat_model = \
  $(VERILATOR_COMPILE) $(if $(and $(filter oq_top,$($(1)_DUT)),$(call verilator_hier,$(1))), \
    --hierarchical $(call verilator_hier,$(1))) \
    -Mdir $(2) -o sim -f rtl/builds/$(call test_build,$(1)).f \
    $(call test_files,$($(1)_FILES)) --top-module $($(1)_TOP)

model_steps = $(if $(call column_top,$(1)), \
                $(call column_model,$(1),$(2),$(call column_dir,$(1)),$(call column_stations,$(call test_build,$(1)))), \
                $(call flat_model,$(1),$(2)))
model_needs = $(if $(call column_top,$(1)),$(call column_dir,$(1))/status)

# The models of the full-size builds and their runs hold the longest chains
# of make ci, so they run at nice 0, and simulator runs and the other models
# at LOW_NICE. The runs of PRIORITY_BUILDS (the
# default build's long tests, the 512 x 512 build and the latency buffer test
# of the window-64 build) go ahead of the short runs of the other full-size
# builds, which run at MODEL_NICE.
#
# The full-size models build in the lanes of MODEL_AFTER (each BUILD:BEFORE
# waits for the model of BEFORE) with JOBS jobs each, and each holds a memory
# slot of the tests while it builds. At most two compile at once, each with
# compilers of 0.3 to 0.55 GB, and never two beside the elaboration of the
# 512 x 512 build. Two compiles at 8 jobs already fill the machine, so the
# lanes cost the chains little time.
PRIORITY_BUILDS ?= default m512 win64
MODEL_AFTER     ?= win64:default lane1:win64 sp2x4:m512 win1024:sp2x4
MODEL_NICE      ?= 5
LOW_NICE        ?= 10
run_nice         = $(if $(call full_size,$(1)),$(if $(filter $(call test_build,$(1)),$(PRIORITY_BUILDS)),0,$(MODEL_NICE)),$(LOW_NICE))
model_nice       = $(if $(call full_size,$(1)),0,$(LOW_NICE))
model_jobs       = $(if $(call full_size,$(1)),$(JOBS),$(VERILATOR_JOBS))
model_slots      = $(if $(call full_size,$(1)),1,0)

# $(call build_model,BUILD): status file of the full-size model of BUILD, if a
# selected test runs from it
build_model = $(foreach test,$(firstword $(foreach other,$(TESTS),$(if $(and $(call full_size,$(other)), \
                $(filter $(1),$(call test_build,$(other))),$(filter verilator,$(call test_sim,$(other)))),$(other)))), \
                $(call model_dir,$(test))/status)
model_after = $(if $(call full_size,$(1)),$(call build_model,$(patsubst $(call test_build,$(1)):%,%, \
                $(filter $(call test_build,$(1)):%,$(MODEL_AFTER)))))

define verilator_model
MODELS += $(call model_name,$(1))

$(call model_dir,$(1))/status: $(call model_needs,$(1)) FORCE | $(call model_after,$(1))
	-@nice -n $(call model_nice,$(1)) $$(PYTHON) scripts/testrun.py model --name $(call model_name,$(1)) --status $$@ \
	  $(if $(call model_needs,$(1)),--needs $(call model_needs,$(1))) \
	  --slots $(call model_slots,$(1)) --slot-count $(HEAVY_SLOTS) --slot-dir $(BUILD)/test/.slots -- \
	  $$(call model_steps,$(1),$(call model_dir,$(1)))
endef

define column_rule
COLUMNS += $(call column_dir,$(1))

$(call column_dir,$(1))/status: FORCE
	-@$$(PYTHON) scripts/testrun.py model --name column-$(call column_key,$(call test_build,$(1))) --status $$@ -- \
	  $$(call column_library,$(call test_build,$(1)),$(call column_dir,$(1)))
endef

MODELS  :=
COLUMNS :=
$(foreach test,$(TESTS),$(if $(filter verilator,$(call test_sim,$(test))), \
  $(if $(filter $(call model_name,$(test)),$(MODELS)),,$(eval $(call verilator_model,$(test)))) \
  $(if $(call column_top,$(test)),$(if $(filter $(call column_dir,$(test)),$(COLUMNS)),,$(eval $(call column_rule,$(test)))))))

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

run_model = $(if $(filter verilator,$(call test_sim,$(1))),$(call model_dir,$(1))/status)

# $(call run_command,TEST,SEED,RUN_DIR)
run_command = $(if $(filter verilator,$(call test_sim,$(1))), \
                $(abspath $(call model_dir,$(1)))/sim +verilator+seed+$(2) $(VERILATOR_RUN), \
                $(call sim_command,$(CURDIR)/$(3)/status.txt,$(2),$($(1)_DUT)) \
                -f rtl/builds/$(call test_build,$(1)).f $(call test_files,$($(1)_FILES)) --top $($(1)_TOP))

test: $(RUN_FILES)
	@$(PYTHON) scripts/testrun.py report --build $(BUILD)/test --known "$(KNOWN_ISSUES)" $(RUNS)

# A run that waits for a memory slot holds a make job, and so does a model
# or column library, which compiles with jobs of its own. The test step of
# make ci gets one job more for each of them, so that no chain of a model
# waits for a job behind the simulator runs.
SLOT_HOLDERS = $(foreach run,$(RUNS),$(if $(filter-out 0,$(call test_slots,$(call run_test,$(subst :,/,$(run))))),$(run)))
TEST_JOBS   ?= $(shell echo $$(( $(JOBS) + $(words $(sort $(SLOT_HOLDERS)) $(MODELS) $(COLUMNS)) )))

# A run that cannot record its result is reported as such, so make goes on
.SECONDEXPANSION:
$(BUILD)/test/%/result: $$(call run_model,$$(call run_test,$$*)) FORCE
	-@nice -n $(call run_nice,$(call run_test,$*)) $(PYTHON) scripts/testrun.py run --dir $(@D) --test $(call run_test,$*) \
	  --seed $(call run_seed,$*) --refused $(SIM_REFUSED) \
	  --model "$(call run_model,$(call run_test,$*))" \
	  --slots $(call test_slots,$(call run_test,$*)) --slot-count $(HEAVY_SLOTS) \
	  --slot-dir $(BUILD)/test/.slots \
	  --timeout $(or $(TIMEOUT),$($(call run_test,$*)_TIMEOUT),$(TEST_TIMEOUT)) -- \
	  $(call run_command,$(call run_test,$*),$(call run_seed,$*),$(@D)) $($(call run_test,$*)_ARGS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

# The 512 x 512 build needs about 13 GB and the others up to about 5 GB
# each. Beside them the largest ran out of memory in make ci, so it runs
# alone after the others, which run at most four at once.
ELAB_LAST ?= m512
ELAB_JOBS ?= 4

elab:
	@$(MAKE) -j$(ELAB_JOBS) $(addprefix elab-,$(filter-out $(ELAB_LAST),$(BUILDS)))
	@$(MAKE) $(addprefix elab-,$(filter $(ELAB_LAST),$(BUILDS)))

# The largest build holds every memory slot of the test runs, so that make ci
# can run the elaboration beside the tests without a full-size model build
# beside it. With the fine time it took 13.1 GB, and the 512 x 512 model
# build 3.8 GB.
ELAB_SLOTS ?= m512
elab_hold   = $(if $(filter $(1),$(ELAB_SLOTS)),$(PYTHON) scripts/testrun.py hold --slots $(HEAVY_SLOTS) \
                --slot-count $(HEAVY_SLOTS) --slot-dir $(BUILD)/test/.slots --)

elab-%: FORCE
	@mkdir -p $(BUILD)/elab/$*
	@echo "elab $* ($(words $(DESIGN_TOPS)) tops)"
	@start=$$SECONDS; \
	for top in $(DESIGN_TOPS); do \
	  $(call elab_hold,$*) $(call synth_lint,$(BUILD)/elab/$*/$$top.json,$$top) $(call design_files,$*) \
	    > $(BUILD)/elab/$*/$$top.log 2>&1 || { cat $(BUILD)/elab/$*/$$top.log; exit 1; }; \
	done; \
	echo "elab $* clean in $$((SECONDS - start)) s"

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------

# A formal.mk registers each run with FORMAL += NAME and these variables:
#
#   NAME_SBY      SymbiYosys file
#   NAME_REACH    label of the assertion that a run expected to fail must fail
#   NAME_TIMEOUT  wall-clock limit in seconds (FORMAL_TIMEOUT)
#
# make formal runs FORMAL_CI, the set that make ci runs, and make formal-all
# every registered run. A proof passes only when the solver proves it, so an
# undecided result or a run past its limit fails. A run with NAME_REACH passes
# only when its own reach assertion fails, and no other.
#
# The limit is kept here rather than in the .sby file, because SymbiYosys
# 0.68 was seen to hang after its own timeout in a prove run.
FORMAL_TIMEOUT ?= 1800
FORMAL         :=
FORMAL_CI      :=
include $(wildcard dv/formal/*/formal.mk)

# The longest runs start first, so that they do not close make formal
FORMAL_FIRST ?= chain_reach trigger_burst sorter sorter_reach

formal: $(addprefix formal-,$(foreach run,$(FORMAL_FIRST),$(filter $(run),$(FORMAL_CI))) \
          $(filter-out $(FORMAL_FIRST),$(FORMAL_CI)))
	@echo "make formal passed $(words $(FORMAL_CI)) runs"

formal-all: $(addprefix formal-,$(FORMAL))
	@echo "make formal-all passed $(words $(FORMAL)) runs"

formal-%: FORCE
	@test -n "$($*_SBY)" || { echo "formal-$*: no run of that name"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@log=$(BUILD)/formal/$*.log; start=$$SECONDS; status=0; \
	timeout -k 60 $(or $($*_TIMEOUT),$(FORMAL_TIMEOUT)) sby -f $($*_SBY) -d $(BUILD)/formal/$* \
	  > $$log 2>&1 || status=$$?; \
	result=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $$log | tail -1); \
	test $$status != 124 -a $$status != 137 || result=TIMEOUT; \
	echo "formal-$*: $${result:-ERROR} in $$((SECONDS - start)) s"; \
	test $$status = 0 || { tail -20 $$log; echo "formal-$*: failed, log in $$log"; exit 1; }; \
	if [ -n "$($*_REACH)" ]; then \
	  failed=$$(sed -n 's/.*summary: *failed assertion \([^ ]*\) at .*/\1/p' $$log | sort -u); \
	  test -n "$$failed" || { echo "formal-$*: no failed assertion in $$log"; exit 1; }; \
	  for name in $$failed; do \
	    case $$name in *.$($*_REACH)) ;; \
	      *) echo "formal-$*: $$name failed, not $($*_REACH)"; exit 1;; esac; \
	  done; \
	  echo "formal-$*: $($*_REACH) reached as expected"; \
	fi

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

MUTANT_TABLE ?= mutants/mutants.tsv

mutants:
	$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants run --joined

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------

# Line, branch and cover-group coverage of the shipped RTL, from the unit
# tests and the 32 x 32 top-level tests, each run in Verilator from a model
# built with coverage and with the cover groups of dv/cover bound in. make
# test runs these testbenches in the simulator, and its own Verilator models
# are those of the full-size builds, so no run of make test can serve here and
# each testbench's coverage model is compiled once for this step. The
# full-size builds take the same RTL files at larger parameters and are not
# built with coverage, so code that only they reach counts as a hole.
#
# COVER_SKIP leaves out tests for run time alone. top_registers_100k and
# top_matrix_config are the two longest runs of the 32 x 32 build (1,400 to
# 1,500 s each in Verilator), and slowctrl also runs the I2C rates and the
# configuration read-back that they reach. top_upset, top_trigger_upset and
# top_counter_resets need a second model of oq_top, with upset probes bound
# into every triplicated register.
#
# The unit tests run every seed. The 32 x 32 top-level tests took 7 to 101 s
# of CPU per seed in Verilator, against a second or less for a unit run, so
# they run their first COVER_TOP_SEEDS seeds, and the tests of
# COVER_ALL_SEEDS every seed.
COVER_BUILD     ?= $(BUILD)/coverage
COVER_LINES     ?= 90
COVER_BRANCHES  ?= 90
COVER_EXCLUDED  ?= dv/cover/exclusions.tsv
COVER_SHIPPED   ?= rtl/*/*.sv
COVER_SKIP      ?= top_registers_100k top_matrix_config top_upset top_trigger_upset \
                   top_counter_resets
COVER_TOP_SEEDS ?= 1
COVER_ALL_SEEDS ?=
COVER_TESTS     ?= $(filter-out $(COVER_SKIP),$(foreach test,$(TESTS), \
                     $(if $(call full_size,$(test)),,$(test))))
COVER_TOP        = $(foreach test,$(COVER_TESTS),$(if $(filter oq_top,$($(test)_DUT)),$(test)))
COVER_UNITS      = $(filter-out $(COVER_TOP),$(COVER_TESTS))
cover_seeds      = $(if $(filter $(1),$(filter-out $(COVER_ALL_SEEDS),$(COVER_TOP))), \
                     $(wordlist 1,$(COVER_TOP_SEEDS),$($(1)_SEEDS)),$($(1)_SEEDS))
cover_runs       = $(foreach test,$(1),$(addprefix $(test):,$(call cover_seeds,$(test))))
cover_files      = $(foreach run,$(call cover_runs,$(1)),$(COVER_BUILD)/test/$(subst :,/,$(run))/result)
COVER_RUNS       = $(call cover_runs,$(COVER_TOP) $(COVER_UNITS))

# The run-time library and the constructors of a model run little, so they
# are compiled without optimization. The rest is compiled at COVER_OPT.
# Without optimization the model of cdc_fifo took 55 s of CPU instead of
# 74 s, but the runs of seu and slowctrl, 30 to 62 s of CPU each at -O1,
# would slow down, and the balance was not measured.
COVER_OPT ?= -O1
ifneq ($(COVER),)
VERILATOR_COMPILE = verilator --binary $(VERILATOR_FLAGS) -j $(VERILATOR_JOBS) \
                    -MAKEFLAGS OPT_FAST=$(COVER_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
endif

# The runs of the 32 x 32 model of oq_top are the longest, so that model and
# its runs go in a make of their own beside that of the unit tests, which
# would otherwise build every unit model before the first top-level run. A run that failed leaves its coverage out and fails this step unless
# it is a listed known issue. CPU time counts every process of the step.
coverage:
	@start=$$SECONDS; rm -rf $(COVER_BUILD); mkdir -p $(COVER_BUILD); \
	for part in top units; do \
	  case $$part in top) files="$(call cover_files,$(COVER_TOP))";; *) files="$(call cover_files,$(COVER_UNITS))";; esac; \
	  test -z "$$files" || $(MAKE) SIM=verilator COVER=1 BUILD=$(COVER_BUILD) $$files > $(COVER_BUILD)/$$part.log 2>&1 \
	    || echo "make coverage: a model or run of the $$part part failed, see $(COVER_BUILD)/$$part.log" & \
	done; wait; \
	cat $(COVER_BUILD)/*.log | grep '^model ' || true; \
	$(PYTHON) scripts/testrun.py report --build $(COVER_BUILD)/test --known "$(KNOWN_ISSUES)" $(COVER_RUNS) \
	  > $(COVER_BUILD)/verdicts.log || status=1; \
	tail -n 3 $(COVER_BUILD)/verdicts.log; \
	$(PYTHON) scripts/coverage.py --build $(COVER_BUILD)/test --out $(COVER_BUILD)/report \
	  --exclusions $(COVER_EXCLUDED) --groups dv/cover --known "$(KNOWN_ISSUES)" \
	  $(foreach pattern,$(COVER_SHIPPED),--shipped '$(pattern)') --lines $(COVER_LINES) --branches $(COVER_BRANCHES) \
	  $(COVER_RUNS) | tee $(COVER_BUILD)/report.log || status=1; \
	times > $(COVER_BUILD)/times.txt; \
	cpu=$$(tail -n 1 $(COVER_BUILD)/times.txt | awk '{ total = 0; for (field = 1; field <= 2; field++) { \
	  split($$field, part, "m"); total += part[1] * 60 + part[2] } printf "%.0f", total }'); \
	echo "make coverage took $$((SECONDS - start)) s and $$cpu s of CPU"; \
	exit $${status:-0}

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

UNIT       ?=
UNIT_SDC   ?= syn/periphery.sdc
UNIT_BUILD ?= default
unit_synth_dir = $(BUILD)/synth/$(UNIT)$(if $(filter-out default,$(UNIT_BUILD)),_$(UNIT_BUILD))

# Parameters of the top, modules kept as black boxes, and a larger limit for
# arrays that are meant to stay flops
synth_words = $(addprefix param=,$(PARAMS)) $(addprefix blackbox=,$(BLACKBOX)) \
              $(if $(MEMORY_BITS),memory_bits=$(MEMORY_BITS))
unit_list = $(firstword $(foreach list,$(UNIT_LISTS), \
              $(if $(shell grep -lw "module $(1)" $(call list_sources,$(list))),$(list))))

# Report the slack, fail on a negative one or a missed clock in the layout
# estimate, and check that every triplicated register kept its three copies
define synth_check
	@cat $(1)/slack.txt
	@estimate="$$($(call synth_estimate,$(1)/synth.log))"; echo "$$estimate"; \
	test -n "$$estimate" || { echo "no clock estimate in $(1)/synth.log"; exit 1; }; \
	case "$$estimate" in *missed*) echo "the layout estimate misses the clock"; exit 1;; esac
	@copies="$$($(call synth_copies,$(1)/netlist.v,0)) $$($(call synth_copies,$(1)/netlist.v,1))"; \
	copies="$$copies $$($(call synth_copies,$(1)/netlist.v,2))"; \
	echo "triplicated copy flip-flops (copy 0, 1, 2): $$copies"; \
	set -- $$copies; test "$$1" = "$$2" -a "$$1" = "$$3" || { echo "a triplicated copy was merged away"; exit 1; }
	@slack=$$(awk '/^worst_setup_slack_ps/ {print $$2}' $(1)/slack.txt); \
	awk -v slack="$$slack" 'BEGIN { exit !(slack != "" && slack + 0 >= 0) }' \
	  || { head -50 $(1)/failing_ends.rpt; echo "negative setup slack, paths in $(1)/failing_paths.rpt"; exit 1; }
endef

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	@test -n "$(call unit_list,$(UNIT))" || { echo "no unit list defines $(UNIT)"; exit 1; }
	@mkdir -p $(unit_synth_dir)
	$(call synth_run,$(unit_synth_dir)/run.json,$(UNIT),$(unit_synth_dir),$(UNIT_SDC), \
	  rtl/builds/$(UNIT_BUILD).f rtl/pkg/pkg.f rtl/common/common.f $(filter-out rtl/common/common.f,$(call unit_list,$(UNIT))),$(synth_words)) \
	  > $(unit_synth_dir)/synth.log 2>&1 || { tail -20 $(unit_synth_dir)/synth.log; exit 1; }
	$(call synth_check,$(unit_synth_dir))

# make synth times the full-size design in two runs, because one run of the
# whole design does not fit the machine (a single column of the default build
# takes 3.7 GB). The first synthesizes oq_top with every column as a black
# box, and the second one column with its own constraints. All columns are
# the same module with the same parameters, so the matrix is N_SP_COLS times
# the second run. The slot table stays in flops by design, hence the memory
# limit.
SYNTH_BUILD       ?= default
SYNTH_DIR          = $(BUILD)/synth/oq_top_$(SYNTH_BUILD)
SYNTH_COLUMN_DIR   = $(BUILD)/synth/oq_column_$(SYNTH_BUILD)
SYNTH_MEMORY_BITS ?= 65536

# $(call synth_summary,TOP_DIR,COLUMN_DIR): cells, macros, area and worst
# setup slack per clock of both runs, and the whole design with the column
# counted once for every column black box in the top netlist, in place of the
# box itself
define synth_summary
	@columns=$$(grep -cE '^ *oq_column ' $(1)/netlist.v || true); \
	test "$$columns" -gt 0 || { echo "no column black box in $(1)/netlist.v"; exit 1; }; \
	figures() { \
	  awk '/^cells / {print $$2}' $$1/results.rpt; \
	  awk '$$NF ~ /^fakeram/ {n += $$1} END {print n + 0}' $$1/cells.rpt; \
	  awk '/^area / {print $$2}' $$1/results.rpt; \
	}; \
	set -- $$(figures $(1)) $$(figures $(2)); \
	test $$# -eq 6 || { echo "results.rpt or cells.rpt of a synthesis run is incomplete"; exit 1; }; \
	printf '%-34s %8s %10s %7s %12s\n' run copies cells macros "area (um2)"; \
	printf '%-34s %8d %10d %7d %12.0f\n' "oq_top, columns as black boxes" 1 $$1 $$2 $$3; \
	printf '%-34s %8d %10d %7d %12.0f\n' "oq_column" $$columns $$4 $$5 $$6; \
	printf '%-34s %8s %10d %7d %12.0f\n' "whole design" "" $$(( $$1 - columns + columns * $$4 )) \
	  $$(( $$2 + columns * $$5 )) $$(awk -v a=$$3 -v b=$$6 -v n=$$columns 'BEGIN {print a + n * b}'); \
	for dir in $(1) $(2); do \
	  awk -v run=$$(basename $$dir) '/^worst_setup_slack_ps_/ {sub("worst_setup_slack_ps_", "", $$1); \
	    printf "%s: worst setup slack of %s %s ps\n", run, $$1, $$2}' $$dir/slack.txt; \
	done
endef

# Both runs go to the end and the figures are printed before a failed check
# fails the target
synth:
	@failed=""; \
	for run in synth-top synth-column; do \
	  $(MAKE) $$run || failed="$$failed $$run"; \
	done; \
	test -f $(SYNTH_DIR)/results.rpt -a -f $(SYNTH_COLUMN_DIR)/results.rpt || { echo "make synth failed:$$failed"; exit 1; }; \
	$(MAKE) synth-summary; \
	test -z "$$failed" || { echo "make synth failed:$$failed"; exit 1; }

synth-summary:
	$(call synth_summary,$(SYNTH_DIR),$(SYNTH_COLUMN_DIR))

synth-top:
	@mkdir -p $(SYNTH_DIR)
	$(call synth_run,$(SYNTH_DIR)/run.json,oq_top,$(SYNTH_DIR),syn/top.sdc, \
	  rtl/builds/$(SYNTH_BUILD).f $(DESIGN_LISTS), \
	  blackbox=oq_column memory_bits=$(SYNTH_MEMORY_BITS) $(synth_words)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(call synth_check,$(SYNTH_DIR))

synth-column:
	@mkdir -p $(SYNTH_COLUMN_DIR)
	$(call synth_run,$(SYNTH_COLUMN_DIR)/run.json,oq_column,$(SYNTH_COLUMN_DIR),syn/column.sdc, \
	  rtl/builds/$(SYNTH_BUILD).f rtl/pkg/pkg.f rtl/common/common.f rtl/matrix/matrix.f,$(synth_words)) \
	  > $(SYNTH_COLUMN_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_COLUMN_DIR)/synth.log; exit 1; }
	$(call synth_check,$(SYNTH_COLUMN_DIR))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

# The 32 x 64 build (syn/pnr/build.f) is placed and routed at both ASAP7
# corners. One run of the whole build does not fit the machine, so each unit
# of PNR_UNITS is synthesized and laid out on its own from the one config and
# SDC in syn/pnr/: one column, and then oq_top with the column's abstract
# placed as a macro for each of its columns.
PNR_CONFIG  ?= syn/pnr/config.mk
PNR_DEFINES ?= syn/pnr/build.f
PNR_DIR      = $(BUILD)/pnr
PNR_UNITS   ?= oq_column oq_top
PNR_CORES   ?= 3

# Synthesis of each unit takes the unit constraints of its clock and the
# file list that defines it. oq_top is synthesized as by make synth-top, with
# the columns as black boxes. The units of PNR_TOP_KEPT keep their modules
# and ports in its netlist, so that the equivalence check can take them one
# at a time.
PNR_BX_UNITS ?= oq_column oq_fastcmd oq_slowctrl
PNR_TOP_KEPT ?= oq_fastcmd oq_slowctrl oq_bridge oq_eoc oq_seu oq_merge oq_sorter oq_trigger oq_framer
pnr_synth_sdc   = $(strip $(if $(filter $(1),oq_top),syn/top.sdc,$(if $(filter $(1),oq_column),syn/column.sdc, \
                    $(if $(filter $(1),$(PNR_BX_UNITS)),syn/bx.sdc,syn/periphery.sdc))))
pnr_synth_lists = $(if $(filter $(1),oq_top),$(DESIGN_LISTS), \
                    rtl/pkg/pkg.f rtl/common/common.f $(filter-out rtl/common/common.f,$(call unit_list,$(1))))
pnr_synth_words = $(if $(filter $(1),oq_top),blackbox=oq_column memory_bits=$(SYNTH_MEMORY_BITS) \
                    $(addprefix keep=,$(PNR_TOP_KEPT))) $(synth_words)

pnr_synth_dir = $(PNR_DIR)/synth/$(1)
pnr_work_dir  = $(PNR_DIR)/$(1)
pnr_results   = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_variables = PNR_UNIT=$(1) PNR_NETLIST=$(abspath $(call pnr_synth_dir,$(1)))/netlist_layout.v NUM_CORES=$(PNR_CORES) \
                PNR_BLOCK_RESULTS=$(abspath $(call pnr_results,oq_column))
pnr_targets   = finish $(if $(filter oq_column,$(1)),generate_abstract)

# The units run one after the other, since oq_top places the column's
# abstract, and the report covers every unit even after a failed run
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do $(MAKE) pnr-$$unit || failed="$$failed $$unit"; done; \
	$(PYTHON) scripts/pnr_report.py $(foreach unit,$(PNR_UNITS),--unit $(unit)=$(call pnr_work_dir,$(unit))) \
	  || failed="$$failed report"; \
	test -z "$$failed" || { echo "make pnr failed:$$failed"; exit 1; }

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(foreach unit,$(PNR_UNITS),--unit $(unit)=$(call pnr_work_dir,$(unit)))

pnr-synth-%: FORCE
	@mkdir -p $(call pnr_synth_dir,$*)
	$(call synth_run,$(call pnr_synth_dir,$*)/run.json,$*,$(call pnr_synth_dir,$*),$(call pnr_synth_sdc,$*), \
	  $(PNR_DEFINES) $(call pnr_synth_lists,$*),$(call pnr_synth_words,$*)) \
	  > $(call pnr_synth_dir,$*)/synth.log 2>&1 || { tail -20 $(call pnr_synth_dir,$*)/synth.log; exit 1; }
	$(call pnr_layout_netlist,$*)
	$(call synth_check,$(call pnr_synth_dir,$*))

# The router's netlist reader takes no parameters on a macro, so they are
# dropped from the column instances of oq_top, whose macro is laid out with
# the same N_STATIONS. The equivalence check of oq_top reads this netlist too.
pnr_layout_netlist = sed -E 's/^( *oq_column) \#\(\.N_STATIONS\([^)]*\)\)/\1/' $(call pnr_synth_dir,$(1))/netlist.v \
                       > $(call pnr_synth_dir,$(1))/netlist_layout.v

# A netlist whose synthesis checks failed is laid out all the same, because
# the layout times it in full. The first call of the flow copies the netlist
# and SDC in, and the second is told that both are up to date, because the
# flow would otherwise redo every stage on each call.
pnr-%: FORCE
	@test -f $(call pnr_synth_dir,$*)/netlist.v || $(MAKE) pnr-synth-$* || test -f $(call pnr_synth_dir,$*)/netlist.v
	@mkdir -p $(call pnr_work_dir,$*)
	$(call pnr_layout_netlist,$*)
	$(call pnr_flow,$(PNR_CONFIG),$(call pnr_work_dir,$*),$(call pnr_variables,$*) synth) \
	  > $(call pnr_work_dir,$*)/flow.log 2>&1 || { tail -30 $(call pnr_work_dir,$*)/flow.log; exit 1; }
	$(call pnr_flow,$(PNR_CONFIG),$(call pnr_work_dir,$*),$(call pnr_variables,$*) \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.v -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc $(call pnr_targets,$*)) \
	  >> $(call pnr_work_dir,$*)/flow.log 2>&1 || { tail -30 $(call pnr_work_dir,$*)/flow.log; exit 1; }

# -----------------------------------------------------------------------------
# Equivalence
# -----------------------------------------------------------------------------

# Each routed netlist of make pnr is proved equal to the RTL of its unit, with
# the RAM macros compared at their pins. A run that ends without a proof,
# within EQ_BUDGET_S or not, fails.
EQ_BUDGET_S ?= 1800
eq_dir       = $(PNR_DIR)/equivalence/$(1)
eq_clocks    = $(if $(filter oq_top,$(1)),i_bx_clk i_per_clk,i_clk)

equivalence: $(addprefix equivalence-,$(PNR_UNITS))

# A reference that holds an x fails its check before the run, because the
# x would let any value of the netlist pass at its bits

equivalence-%: FORCE
	@test -f $(call pnr_results,$*)/6_final.v || { echo "no routed netlist of $*"; exit 1; }
	@rm -rf $(call eq_dir,$*) && mkdir -p $(call eq_dir,$*)/in
	$(call eq_reference,$*,$(call eq_dir,$*)/in/ref.v,$(PNR_DEFINES) $(call pnr_synth_lists,$*),$(if $(filter oq_top,$*),oq_column)) \
	  > $(call eq_dir,$*)/ref.log 2>&1 || { tail -20 $(call eq_dir,$*)/ref.log; exit 1; }
	cp $(call pnr_results,$*)/6_final.v $(call eq_dir,$*)/in/net.v
	cp -r $(call pnr_synth_dir,$*)/stages $(call eq_dir,$*)/in/stages
	@x_findings="$$($(call eq_x_findings,$(call eq_dir,$*)/in/ref.v.findings))"; \
	test -z "$$x_findings" || { echo "$$x_findings" | sed 's/^/reference holds an x: /'; exit 1; }
	$(call eq_job,$(call eq_dir,$*)/job.yaml,$*,$(call eq_clocks,$*),$(EQ_BUDGET_S),$(EQ_X_FREE),rtl,in/stages)
	@status=0; ($(call eq_run,$(call eq_dir,$*),job.yaml)) > $(call eq_dir,$*)/eq.log 2>&1 || status=$$?; \
	grep -i "verdict" $(call eq_dir,$*)/eq.log | tail -1; \
	echo "equivalence $*: exit code $$status"; exit $$status

# oq_top is too large for one check, so it is checked in parts that together
# cover its routed netlist. The synthesis of oq_top keeps each unit of
# PNR_TOP_KEPT as a module with the ports of its RTL. Each kept unit is
# checked against its RTL with the parameters of its place, with the kept
# units inside it as boxes. The glue (oq_top with the kept units and the
# columns as boxes) is checked against the RTL of oq_top with the same
# boxes, and the routed netlist against the synthesized one. References are
# written from the top down, since each takes its parameters from the boxes
# of its parent's. The checks run EQ_JOBS at a time, each within EQ_BUDGET_S,
# and take no hints, because the synthesis stages cover the whole of oq_top.
EQ_JOBS      ?= 2
eq_top_parts  = $(call eq_dir,oq_top)/parts
eq_units      = $(PYTHON) scripts/eq_units.py $(1) --out $(eq_top_parts)

equivalence-oq_top: FORCE
	@test -f $(call pnr_synth_dir,oq_top)/netlist_layout.v || { echo "no synthesized netlist of oq_top"; exit 1; }
	@rm -rf $(call eq_dir,oq_top) && mkdir -p $(eq_top_parts)
	$(call eq_units,split) --netlist $(call pnr_synth_dir,oq_top)/netlist_layout.v --top oq_top \
	  --kept $(PNR_TOP_KEPT) --boxes oq_column
	@for part in $$(cat $(eq_top_parts)/parts.txt); do \
	  parameters="$$($(call eq_units,parameters) --part $$part --box-comment '$(EQ_BOX_COMMENT)')" || exit 1; \
	  $(MAKE) --no-print-directory equivalence-reference EQ_PART=$$part EQ_PART_PARAMETERS="$$parameters" || exit 1; \
	  $(call eq_units,rename) --part $$part --box-comment '$(EQ_BOX_COMMENT)' || exit 1; \
	done
	@if test -f $(call pnr_results,oq_top)/6_final.v; then \
	  $(call eq_units,layout) --netlist $(call pnr_synth_dir,oq_top)/netlist_layout.v \
	    --routed $(call pnr_results,oq_top)/6_final.v --boxes oq_column --box-comment '$(EQ_BOX_COMMENT)'; \
	else echo "no routed netlist of oq_top, so its part is not run"; fi
	@echo layout >> $(eq_top_parts)/parts.txt
	@$(MAKE) --no-print-directory -k -j$(EQ_JOBS) \
	  $$(cd $(eq_top_parts) && for part in $$(cat parts.txt); do test ! -f $$part/in/net.v || echo equivalence-part-$$part; done) || true
	@failed=""; for part in $$(cat $(eq_top_parts)/parts.txt); do \
	  status=$$(cat $(eq_top_parts)/$$part/status 2>/dev/null || echo "none"); \
	  echo "equivalence oq_top $$part: exit code $$status, $$(cat $(eq_top_parts)/$$part/time 2>/dev/null)"; \
	  test "$$status" = 0 || failed="$$failed $$part"; \
	done; \
	test -z "$$failed" || { echo "equivalence oq_top failed:$$failed"; exit 1; }; \
	echo "equivalence oq_top: every part proved"

equivalence-reference:
	$(call eq_reference,$(shell cat $(eq_top_parts)/$(EQ_PART)/top),$(eq_top_parts)/$(EQ_PART)/in/ref.v, \
	  $(PNR_DEFINES) $(DESIGN_LISTS),$(shell cat $(eq_top_parts)/$(EQ_PART)/boxes),$(EQ_PART_PARAMETERS)) \
	  > $(eq_top_parts)/$(EQ_PART)/ref.log 2>&1 || { tail -20 $(eq_top_parts)/$(EQ_PART)/ref.log; exit 1; }

equivalence-part-%: FORCE
	@$(MAKE) --no-print-directory equivalence-part EQ_PART=$*

equivalence-part: EQ_PART_DIR = $(eq_top_parts)/$(EQ_PART)
equivalence-part:
	@rm -f $(EQ_PART_DIR)/status
	@x_findings="$$(test ! -f $(EQ_PART_DIR)/in/ref.v.findings || $(call eq_x_findings,$(EQ_PART_DIR)/in/ref.v.findings))"; \
	test -z "$$x_findings" || { echo "$$x_findings" | sed 's/^/$(EQ_PART): reference holds an x: /'; \
	  echo 1 > $(EQ_PART_DIR)/status; exit 1; }
	$(call eq_job,$(EQ_PART_DIR)/job.yaml,$(shell cat $(EQ_PART_DIR)/top),$(shell cat $(EQ_PART_DIR)/clocks), \
	  $(EQ_BUDGET_S),$(EQ_X_FREE),$(if $(filter layout,$(EQ_PART)),gates,rtl))
	@start=$$SECONDS; status=0; ($(call eq_run,$(EQ_PART_DIR),job.yaml)) > $(EQ_PART_DIR)/eq.log 2>&1 || status=$$?; \
	echo "$$((SECONDS - start)) s" > $(EQ_PART_DIR)/time; echo $$status > $(EQ_PART_DIR)/status; \
	echo "equivalence oq_top $(EQ_PART): exit code $$status in $$((SECONDS - start)) s"; exit $$status

# -----------------------------------------------------------------------------
# Netlist tests
# -----------------------------------------------------------------------------

# The synthesized netlists of the layout build run with the platform's cell
# models and the RAM macros' models, the column netlist taking the place of
# the column black boxes of oq_top. The column instances lose their parameter
# in a copy of the top netlist, since the column netlist has none. Netlists
# are given by full paths, because each test runs in its own folder.
# OQ_GATE_NETLIST turns the testbench's reads of RTL nets into stops.
ASAP7_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
                    $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_DIR       = $(PNR_DIR)/netlist
NETLIST_TIMEOUT  ?= 3600
NETLIST_TOP       = $(call pnr_synth_dir,oq_top)/netlist.v
NETLIST_COLUMN    = $(call pnr_synth_dir,oq_column)/netlist.v
NETLIST_TOP_COPY  = $(NETLIST_DIR)/oq_top_netlist.v
NETLIST_SOURCES   = +define+OQ_GATE_NETLIST -f $(PNR_DEFINES) -f rtl/pkg/pkg.f rtl/macros/oq_macro_model.sv $(wildcard rtl/macros/fakeram*.sv) \
                    $(ASAP7_CELL_MODELS) $(abspath $(NETLIST_TOP_COPY) $(NETLIST_COLUMN))
NETLIST_TESTS     = netlist-reset netlist-smoke netlist-upset

# Test, top modules, random start and arguments. netlist-reset starts from
# unknown values and checks that every output is known after reset. The
# others start every flop from a random state and run the top-level smoke
# test, netlist-smoke with FINE_TIME set so that the fine time of every hit is
# checked through the gates.
netlist-reset_TOP     := tb_netlist_reset
netlist-reset_RANDOM  :=
netlist-reset_ARGS    := dv/netlist/tb_netlist_reset.sv
netlist-smoke_TOP     := tb_top
netlist-smoke_RANDOM  := yes
netlist-smoke_ARGS    := -f dv/top/tb_top.f +TEST=smoke +RATE=0.10 +CROSSINGS=200 +FINE_TIME=1

# netlist-upset runs its smoke test twice, with and without three upsets
# forced into one copy of a triplicated register each. The copy flops are
# found by name in the netlists, and both runs record every output change.
NETLIST_UPSET_CROSSINGS ?= 4000
netlist-upset_TOP       := tb_top --top tb_netlist_upset
netlist-upset_RANDOM    := yes
netlist-upset_ARGS      := -f dv/top/tb_top.f dv/netlist/tb_netlist_upset.sv \
                           +incdir+$(abspath $(NETLIST_DIR)/netlist-upset) +TEST=smoke +RATE=0.10 \
                           +CROSSINGS=$(NETLIST_UPSET_CROSSINGS) +OUTPUT_RECORD=outputs.txt

# $(call netlist_run,TEST,RUN_DIR,EXTRA_ARGS)
netlist_run = $(PYTHON) scripts/testrun.py run --dir $(2) --test $(subst /,-,$(2:$(NETLIST_DIR)/%=%)) --seed 1 --refused $(SIM_REFUSED) \
                --timeout $(NETLIST_TIMEOUT) -- \
                $(call sim_netlist_command,$(abspath $(2))/status.txt,1,$($(1)_RANDOM)) \
                $(NETLIST_SOURCES) $($(1)_ARGS) $(3) --top $($(1)_TOP)

# The tests run one after the other, because each is a large simulation
netlist-test:
	@failed=""; \
	for test in $(NETLIST_TESTS); do $(MAKE) $$test || failed="$$failed $$test"; done; \
	test -z "$$failed" || { echo "make netlist-test failed:$$failed"; exit 1; }

$(NETLIST_TOP_COPY): FORCE
	@test -f $(NETLIST_TOP) -a -f $(NETLIST_COLUMN) \
	  || { echo "run make pnr-synth-oq_column and make pnr-synth-oq_top first"; exit 1; }
	@mkdir -p $(@D)
	sed -E 's/^( *oq_column) #\(\.N_STATIONS\([^)]*\)\)/\1/' $(NETLIST_TOP) > $@

netlist-reset netlist-smoke: $(NETLIST_TOP_COPY) FORCE
	@$(call netlist_run,$@,$(NETLIST_DIR)/$@)
	@grep -q '^passed' $(NETLIST_DIR)/$@/result

# Both runs must pass the smoke test's own checks and the upset module's
# counter check, and their output records must be the same line for line
netlist-upset: $(NETLIST_TOP_COPY) FORCE
	@mkdir -p $(NETLIST_DIR)/$@ && rm -f $(NETLIST_DIR)/$@/*/outputs.txt
	$(PYTHON) dv/netlist/upset_sites.py --top $(NETLIST_TOP_COPY) --column $(NETLIST_COLUMN) \
	  -o $(NETLIST_DIR)/$@/netlist_upset_sites.svh
	@$(call netlist_run,$@,$(NETLIST_DIR)/$@/plain)
	@$(call netlist_run,$@,$(NETLIST_DIR)/$@/upsets,+NETLIST_UPSETS)
	@grep -q '^passed' $(NETLIST_DIR)/$@/plain/result && grep -q '^passed' $(NETLIST_DIR)/$@/upsets/result
	@test -s $(NETLIST_DIR)/$@/plain/outputs.txt || { echo "netlist-upset: no output record"; exit 1; }
	@cmp $(NETLIST_DIR)/$@/plain/outputs.txt $(NETLIST_DIR)/$@/upsets/outputs.txt
	@echo "netlist-upset: $$(wc -l < $(NETLIST_DIR)/$@/plain/outputs.txt) output changes, the same in both runs"

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------

# The tests run beside the proofs, lint, coverage, the mutants and the
# elaboration check, whose 512 x 512 build takes a memory slot of the tests.
# The proofs and coverage go first, since the longest proofs take several
# minutes each and the 32 x 32 runs of coverage form the longest chain of the
# steps.
CI_BESIDE_TEST ?= formal lint coverage mutants elab
CI_AFTER_TEST  ?=

# The steps of CI_BESIDE_TEST start with the tests, dealt in turn onto
# CI_LANES lanes, each of which runs its steps in the order of the list. With
# three lanes lint and the elaboration check share one, so that their
# 512 x 512 runs (2 and 13 GB) never meet. The steps run at CI_NICE, below the models
# and runs of the full-size builds, whose chains are the longest, but above
# the simulator runs of the tests, because the longest proof (about 530 s)
# and the mutants after it form a chain of their own. They run with
# CI_STEP_JOBS jobs each, half as many lint and proof runs at once as with
# JOBS, to leave memory to the model builds and runs. Lint of the 512 x 512
# build took 2.1 GB and of the others 0.6 to 0.7 GB. Each step writes its own
# log, printed when all have ended.
CI_LANES     ?= 3
CI_NICE      ?= 5
CI_STEP_JOBS ?= 4

# Times of single runs, each taken alone with 2 or 3 jobs on the shared
# machine at load averages of 25 to 70, so that the CPU times rather than the
# wall times carry over to make ci. The other full-size models and their
# runs, the proofs and the elaboration check were not timed this way.
#
#   Run                                         CPU (s)   Wall (s)
#   column library, 256 x 4                          89         75
#   column library, 512 x 4                         185        448
#   column library, 256 x 2 (2 x 4 build)            85        221
#   same, __Slow files at SLOW_OPT                   77        117
#   default model, -O1 (verilation 88, C++ 640)     727      1,136
#   top_peak                                        612        875
#   top_matrix_config_sample                        515        738
#   top_trigger_target                              374        585
#   top_bx_reset_peak                               187        346
#   top_all_stations                                168        317
#   top_smoke_default                               168        312
#   352 simulator runs, 2 jobs                    2,409      3,061
#   longest simulator run, top_counter_resets       125        211
#   lint-m512                                       111        137
#   lint-default                                     57         60
#   lint-m32                                         50         55
#
# From these, the default model is ready about 260 s into make test, and
# top_peak ends near 900 s. All steps of make ci take about 13,000 s of CPU,
# close to the 14,400 CPU-seconds of 8 cores in half an hour, so CPU time,
# not the order of the steps, now sets the length of make ci.

# $(call ci_step,STEP,COMMAND): run one step into its log and status file
ci_step = step=$$SECONDS; status=0; $(2) > $(BUILD)/ci/$(1).log 2>&1 || status=$$?; \
          echo "$$status $$((SECONDS - step))" > $(BUILD)/ci/$(1).status

ci:
	@start=$$SECONDS; failed=""; durations=""; rm -rf $(BUILD)/ci; mkdir -p $(BUILD)/ci; \
	( $(call ci_step,test,$(MAKE) -j$(TEST_JOBS) test) ) & \
	for lane in $$(seq $(CI_LANES)); do \
	  ( index=0; \
	    for target in $(CI_BESIDE_TEST); do \
	      index=$$((index + 1)); test $$(( (index - 1) % $(CI_LANES) + 1 )) = $$lane || continue; \
	      $(call ci_step,$$target,nice -n $(CI_NICE) $(MAKE) -j$(CI_STEP_JOBS) $$target); \
	    done ) & \
	done; \
	wait; \
	for target in $(CI_BESIDE_TEST) test; do \
	  cat $(BUILD)/ci/$$target.log; set -- $$(cat $(BUILD)/ci/$$target.status); \
	  test "$$1" = 0 || failed="$$failed $$target"; durations="$$durations $$target=$$2"; \
	done; \
	for target in $(CI_AFTER_TEST); do \
	  step=$$SECONDS; $(MAKE) $$target || failed="$$failed $$target"; \
	  durations="$$durations $$target=$$((SECONDS - step))"; \
	done; \
	for duration in $$durations; do echo "make ci step $${duration%%=*} took $${duration#*=} s"; done; \
	echo "make ci took $$((SECONDS - start)) s with $(JOBS) jobs"; \
	test -z "$$failed" || { echo "make ci failed:$$failed"; exit 1; }; \
	echo "make ci passed"

print-tools:
	@echo $(TOOL_COMMANDS)

versions:
	@$(SIM_VERSION)
	@$(SYNTH_VERSION)
	@$(PNR_VERSION)
	@$(EQ_VERSION)
	@verilator --version
	@slang --version

clean:
	rm -rf $(BUILD)

FORCE:
