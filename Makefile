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

.PHONY: ci lint test elab formal mutants synth-unit synth print-tools versions clean FORCE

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

TESTS :=
include $(wildcard dv/unit/*/test.mk dv/top/*.mk)

RUNS      := $(foreach test,$(TESTS),$(addprefix $(test):,$($(test)_SEEDS)))
RUN_FILES := $(foreach run,$(RUNS),$(BUILD)/test/$(subst :,/,$(run))/result)

run_test   = $(word 1,$(subst /, ,$(1)))
run_seed   = $(word 2,$(subst /, ,$(1)))
test_files = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

# Top-level runs of the larger builds take several GB each, so they share
# HEAVY_SLOTS slots and the 512 x 512 build takes all of them
HEAVY_SLOTS ?= 2
test_slots   = $(or $($(1)_SLOTS),$(if $(filter oq_top,$($(1)_DUT)),$(if $(filter m32,$($(1)_BUILD)),0,$(if $(filter m512,$($(1)_BUILD)),$(HEAVY_SLOTS),1)),0))

test: $(RUN_FILES)
	@$(PYTHON) scripts/testrun.py report --build $(BUILD)/test --known "$(KNOWN_ISSUES)" $(RUNS)

# A run that cannot record its result is reported as such, so make goes on
$(BUILD)/test/%/result: FORCE
	-@$(PYTHON) scripts/testrun.py run --dir $(@D) --test $(call run_test,$*) \
	  --seed $(call run_seed,$*) --refused $(SIM_REFUSED) \
	  --slots $(call test_slots,$(call run_test,$*)) --slot-count $(HEAVY_SLOTS) \
	  --slot-dir $(BUILD)/test/.slots \
	  --timeout $(or $(TIMEOUT),$($(call run_test,$*)_TIMEOUT),$(TEST_TIMEOUT)) -- \
	  $(call sim_command,$(CURDIR)/$(@D)/status.txt,$(call run_seed,$*),$($(call run_test,$*)_DUT)) \
	  -f rtl/builds/$(or $($(call run_test,$*)_BUILD),default).f \
	  $(call test_files,$($(call run_test,$*)_FILES)) \
	  --top $($(call run_test,$*)_TOP) $($(call run_test,$*)_ARGS)

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

# The 512 x 512 build needs about 8 GB and the others about 2 GB each, so
# the largest starts first and at most four run at once
ELAB_FIRST ?= m512
ELAB_JOBS  ?= 4

elab:
	@$(MAKE) -j$(ELAB_JOBS) $(addprefix elab-,$(filter $(ELAB_FIRST),$(BUILDS)) $(filter-out $(ELAB_FIRST),$(BUILDS)))

elab-%: FORCE
	@mkdir -p $(BUILD)/elab/$*
	@echo "elab $* ($(words $(DESIGN_TOPS)) tops)"
	@start=$$SECONDS; \
	for top in $(DESIGN_TOPS); do \
	  $(call synth_lint,$(BUILD)/elab/$*/$$top.json,$$top) $(call design_files,$*) \
	    > $(BUILD)/elab/$*/$$top.log 2>&1 || { cat $(BUILD)/elab/$*/$$top.log; exit 1; }; \
	done; \
	echo "elab $* clean in $$((SECONDS - start)) s"

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------

FORMAL :=
include $(wildcard dv/formal/*/formal.mk)

formal: $(addprefix formal-,$(FORMAL))

formal-%: FORCE
	sby -f $($*_SBY) -d $(BUILD)/formal/$*

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

MUTANT_TABLE ?= mutants/mutants.tsv

mutants:
	$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) --work $(BUILD)/mutants run --joined

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

UNIT     ?=
UNIT_SDC ?= syn/periphery.sdc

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
	  || { cat $(1)/failing_ends.rpt; echo "negative setup slack, paths in $(1)/failing_paths.rpt"; exit 1; }
endef

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit needs UNIT=<module>"; exit 1; }
	@test -n "$(call unit_list,$(UNIT))" || { echo "no unit list defines $(UNIT)"; exit 1; }
	@mkdir -p $(BUILD)/synth/$(UNIT)
	$(call synth_run,$(BUILD)/synth/$(UNIT)/run.json,$(UNIT),$(BUILD)/synth/$(UNIT),$(UNIT_SDC), \
	  rtl/builds/default.f rtl/pkg/pkg.f rtl/common/common.f $(filter-out rtl/common/common.f,$(call unit_list,$(UNIT))),$(synth_words)) \
	  > $(BUILD)/synth/$(UNIT)/synth.log 2>&1 || { tail -20 $(BUILD)/synth/$(UNIT)/synth.log; exit 1; }
	$(call synth_check,$(BUILD)/synth/$(UNIT))

SYNTH_BUILD ?= default
SYNTH_DIR    = $(BUILD)/synth/oq_top_$(SYNTH_BUILD)

synth:
	@mkdir -p $(SYNTH_DIR)
	$(call synth_run,$(SYNTH_DIR)/run.json,oq_top,$(SYNTH_DIR),syn/top.sdc, \
	  rtl/builds/$(SYNTH_BUILD).f $(DESIGN_LISTS),$(synth_words)) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -20 $(SYNTH_DIR)/synth.log; exit 1; }
	$(call synth_check,$(SYNTH_DIR))

# -----------------------------------------------------------------------------
# CI
# -----------------------------------------------------------------------------

ci:
	@failed=""; \
	for target in lint test elab mutants; do \
	  $(MAKE) $$target || failed="$$failed $$target"; \
	done; \
	test -z "$$failed" || { echo "make ci failed:$$failed"; exit 1; }; \
	echo "make ci passed"

print-tools:
	@echo $(TOOL_COMMANDS)

versions:
	@$(SIM_VERSION)
	@$(SYNTH_VERSION)
	@verilator --version
	@slang --version

clean:
	rm -rf $(BUILD)

FORCE:
