# ============================================================================
# Makefile : lint, test, elaboration and implementation targets
# ============================================================================

SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c
.DEFAULT_GOAL := ci

RTL_F      ?= rtl/nk_rtl.f
BUILD      ?= build
FLOW_HOME  ?= /opt/orfs/flow
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
PYTHON     ?= python3

MIN_PARAMS := EN_LEARNING=0 EN_HOSTPORT=0 EN_RC_POLICING=0 EN_RESIDENCE=0 EN_STATISTICS=0

# Fragments append their targets to these lists, and the simulation binaries
# that several targets share to TEST_BINARIES
UNIT_TESTS    :=
TOP_TESTS     :=
TEST_BINARIES :=

# The chip testbench's builds and run macros come first, because the other
# fragments define their targets with them
include mk/top.mk
include $(sort $(filter-out mk/coverage.mk mk/top.mk,$(wildcard mk/*.mk)))

TEST_TARGETS = $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: ci test test-top lint elab synth synth-unit pnr model mutants clean prebuild

# ============================================================================
# Compiler cache
# ============================================================================

# Verilator writes one C++ file per split instead of one per build job, so a
# mutated copy of the tree recompiles only the files that its change touches.
# The cache lives in the build folder, and a caller may point it elsewhere.
TOP_VFLAGS += --output-groups 0

# Each top-level run writes its own coverage data (coverage.mk)
TOP_RUN_FLAGS += +verilator+coverage+file+$(COVERAGE_DAT)/$@.dat

ifneq ($(shell command -v ccache),)
export OBJCACHE          ?= ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Coverage changes the flags of the shared binaries, so it comes last
include mk/coverage.mk

# ============================================================================
# Test and CI
# ============================================================================

# Every target runs even after a failure, in parallel once the shared
# binaries are built. The last line counts targets.
prebuild: $(TEST_BINARIES)

test-top: $(filter test-top-%,$(TOP_TESTS))

test:
	@MAKE="$(MAKE)" scripts/run_targets.sh $(BUILD)/results/test $(TEST_TARGETS)

# The count covers lint, each test target, elab, formal, coverage and mutants.
# Formal, elab and lint need no simulation binary, so they run beside the
# prebuild. Coverage and mutants read the results of the others, so they run
# last. The longest tests start first, so that none of them is left running
# alone at the end.
CI_BESIDE := formal elab lint
CI_FIRST  := test-dispatch-overload test-dispatch test-top-lookahead test-top-step_load \
             test-top-random_mix test-top-random_mix-reduced test-top-host_rings test-top-random_mix-s2 test-top-guard_margin test-top-guard_drr \
             test-top-sustained test-top-sustained-min test-top-order_strict \
             test-top-order_strict-min test-top-learn_age test-top-step_staged \
             test-top-slew_dispatch test-top-reset test-top-full_load test-top-full_load-s2 \
             test-nk_queue test-nk_buffer test-nk_sync

ci:
	@MAKE="$(MAKE)" NK_BESIDE="$(CI_BESIDE)" NK_LAST="coverage mutants" \
	  scripts/run_targets.sh $(BUILD)/results/ci $(CI_BESIDE) \
	  $(filter $(TEST_TARGETS),$(CI_FIRST)) $(filter-out $(CI_FIRST),$(TEST_TARGETS)) coverage mutants

# ============================================================================
# Lint
# ============================================================================

LINT_BUILDS := default min

LINT_PARAMS_default :=
LINT_PARAMS_min     := $(MIN_PARAMS)

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --top-module nk_top lint/verilator_waivers.vlt
SLANG_LINT     := $(SLANG) -q --top nk_top -Wextra -Werror -f lint/slang_waivers.f

lint: $(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR_LINT) $(addprefix -G,$(LINT_PARAMS_$*)) -f $(RTL_F) \
	  2>&1 | tee $(BUILD)/lint/verilator-$*.log

lint-slang-%:
	@mkdir -p $(BUILD)/lint
	$(SLANG_LINT) $(addprefix -G ,$(LINT_PARAMS_$*)) -f $(RTL_F) \
	  2>&1 | tee $(BUILD)/lint/slang-$*.log

# ============================================================================
# Elaboration checks
# ============================================================================

elab: $(addprefix elab-,$(LINT_BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab/$*
	@test -d $(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  || (echo "elab: ASAP7 platform not found under FLOW_HOME=$(FLOW_HOME)"; exit 1)
	ELAB_DIR=$(BUILD)/elab/$* ELAB_PARAMS="$(LINT_PARAMS_$*)" RTL_F=$(RTL_F) \
	  FLOW_HOME=$(FLOW_HOME) $(YOSYS) -q -l $(BUILD)/elab/$*/elab.log -c scripts/elab.tcl
	@tail -n 1 $(BUILD)/elab/$*/summary.txt

# ============================================================================
# Synthesis and layout, outside CI
# ============================================================================

ORFS_ARGS = -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk NK_HOME=$(CURDIR)

# Timing reports land in build/synth
synth:
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(BUILD)/synth synth
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(BUILD)/synth NK_REPORT_DIR=$(CURDIR)/$(BUILD)/synth \
	  RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=nk_sta run
	@cat $(BUILD)/synth/summary.txt

# One unit alone with its own clock, for example make synth-unit UNIT=nk_buffer
SYNTH_UNIT = $(or $(UNIT),nk_buffer)

synth-unit:
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(BUILD)/synth_$(SYNTH_UNIT) NK_UNIT=$(SYNTH_UNIT) synth
	$(MAKE) $(ORFS_ARGS) WORK_HOME=$(CURDIR)/$(BUILD)/synth_$(SYNTH_UNIT) NK_UNIT=$(SYNTH_UNIT) \
	  NK_REPORT_DIR=$(CURDIR)/$(BUILD)/synth_$(SYNTH_UNIT) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=nk_sta run
	@cat $(BUILD)/synth_$(SYNTH_UNIT)/summary.txt

# Layout (make pnr, make pnr UNIT=<unit>) and the gate-level test are in
# mk/pnr.mk and mk/gate.mk

# ============================================================================
# Protocol model, outside CI
# ============================================================================

model:
	scripts/run_model.sh

# ============================================================================
# Mutants
# ============================================================================

MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_WORK  := $(BUILD)/mutants
MUTANTS      := $(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) --work $(MUTANT_WORK)

# Rows as id:target, and the tests that judge them
MUTANT_ROWS    := $(shell awk -F'\t' '/^M[0-9]/ { print $$1 ":" $$7 }' $(MUTANT_TABLE))
MUTANT_IDS     ?= $(foreach row,$(MUTANT_ROWS),$(firstword $(subst :, ,$(row))))
mutant_target   = $(lastword $(subst :, ,$(filter $(1):%,$(MUTANT_ROWS))))
KNOWN_TARGETS  := $(shell awk -F'\t' '/^[^#]/ { print $$1 }' dv/known_issues.tsv)
MUTANT_TARGETS  = $(filter-out $(KNOWN_TARGETS),$(sort $(foreach id,$(MUTANT_IDS),$(call mutant_target,$(id)))))
MUTANT_BINARIES = $(sort $(foreach target,$(MUTANT_TARGETS),\
                    $(if $(TOP_CONFIG_$(target)),$(TOP_BUILD)/$(TOP_CONFIG_$(target))/Vnk_tb_top)))

# A row is judged only by a test that passes on the unmodified tree. Inside
# make ci that result comes from the same run, and alone the tests run here
# first, one at a time, which also leaves the objects that the copies reuse.
MUTANT_STATUS = $(or $(NK_TEST_STATUS),$(BUILD)/results/mutants-base/status.tsv)

.PHONY: mutants mutants-base mutants-draw $(addprefix mutant-,$(MUTANT_IDS))

# Rows run in parallel as make -j allows, each on its own copy of the tree
mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@$(MUTANTS) report $(MUTANT_IDS)

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: mutants-base
	@rm -f $(MUTANT_WORK)/$*.json
	@$(MUTANTS) run $* --status $(MUTANT_STATUS) \
	  --build $(or $(TOP_CONFIG_$(call mutant_target,$*)),unit)

mutants-base: $(MUTANT_BINARIES)
	@if [ -z "$${NK_TEST_STATUS:-}" ]; then \
	  MAKE="$(MAKE)" NK_LAST="" NK_JOBS=1 NK_PREBUILD=no scripts/run_targets.sh \
	    $(BUILD)/results/mutants-base $(MUTANT_TARGETS) | tail -n 1 || true; \
	fi

mutants-draw:
	$(MUTANTS) draw

clean:
	rm -rf $(BUILD)/* obj_dir
