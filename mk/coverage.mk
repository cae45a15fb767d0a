# ============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# ============================================================================

COVERAGE_BUILD   := $(BUILD)/coverage
COVERAGE_DAT     := $(COVERAGE_BUILD)/dat
COVERAGE_EXCLUDE := dv/coverage/exclusions.tsv
COVERAGE_MIN     := 90
COVERAGE_VFLAGS  := --coverage-line --coverage-user
COVERAGE_SV      := dv/coverage/nk_cover.sv
COVERAGE_EXIT    := dv/coverage/nk_cover_exit.cpp

# ----------------------------------------------------------------------------
# Top level, from the test runs themselves
# ----------------------------------------------------------------------------

# The shared top-level binaries carry the counters, and each run writes its
# own data file. The testbench ends a run through the C library exit, which
# is wrapped so that the data is written first.
COVERAGE_TOP_BINARIES := $(TOP_BINARIES)

# The coverage set-up of the model is one long cold function per split, which
# gcc took over twenty minutes to compile at -O1. The cold files are compiled
# unoptimized, as Verilator intends, and the rest stays at -O1.
COVERAGE_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

$(COVERAGE_TOP_BINARIES): TOP_VFLAGS := $(filter-out -CFLAGS -O1,$(TOP_VFLAGS)) $(COVERAGE_OPT) \
  $(COVERAGE_VFLAGS) $(COVERAGE_SV) $(abspath $(COVERAGE_EXIT)) -LDFLAGS -Wl,--wrap=exit
$(COVERAGE_TOP_BINARIES): $(COVERAGE_SV) $(COVERAGE_EXIT)

# ----------------------------------------------------------------------------
# Unit testbenches, from the test runs themselves
# ----------------------------------------------------------------------------

# The unit benches are built once with counters, and each test run writes its
# own data file. The counters change the random stimulus of some benches
# against a build without them, so mutant copies build the same way.
COVERAGE_UNIT_BINARIES := $(COMMON_BUILD)/fifo/Vtb_nk_common $(COMMON_BUILD)/fifo_tiled/Vtb_nk_common \
                          $(COMMON_BUILD)/ram/Vtb_nk_ram \
                          $(COMMON_BUILD)/ram_tiled/Vtb_nk_ram \
                          $(foreach size,$(NK_BUFFER_SIZES),$(NK_BUFFER_BUILD)/$(size)/Vtb_nk_buffer) \
                          $(NK_QUEUE_BUILD)/obj/Vtb_nk_queue $(NK_LOOKUP_BUILD)/default/Vnk_lookup_tb \
                          $(NK_LOOKUP_BUILD)/min/Vnk_lookup_tb $(NK_SYNC_BUILD)/Vtb_nk_sync

$(COVERAGE_UNIT_BINARIES): $(COVERAGE_SV)

# Flags of a unit build in place of its own C++ flags. Most benches spend far
# longer in gcc than in their runs, so their model is compiled unoptimized;
# nk_sync runs long enough to keep -O1.
UNIT_OPT             := -O0
COVERAGE_UNIT_VFLAGS  = $(COVERAGE_VFLAGS) $(COVERAGE_SV) \
                        -MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_GLOBAL=-O1"

$(NK_SYNC_BUILD)/Vtb_nk_sync: UNIT_OPT := -O1

# Data file of every unit run, each of which must be present
COVERAGE_UNIT_RUNS = common-fifo common-fifo_tiled common-ram common-ram_tiled \
                     $(foreach run,$(NK_BUFFER_RUNS),nk_buffer-$(subst :,-,$(run))) \
                     nk_queue nk_lookup nk_lookup-min \
                     $(foreach run,$(NK_SYNC_RUNS),nk_sync-$(subst :,-,$(run)))

# $(1) run name
coverage_file = +verilator+coverage+file+$(COVERAGE_DAT)/$(strip $(1)).dat

# $(1) name pattern of a target's data files, removed before its runs
coverage_clear = @mkdir -p $(COVERAGE_DAT) && rm -f $(COVERAGE_DAT)/$(strip $(1)).dat

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

# Inside make ci the runs have already written their data. Alone, the target
# runs the tests first.
.PHONY: coverage
coverage:
	@if [ -z "$${NK_TEST_STATUS:-}" ]; then \
	  MAKE="$(MAKE)" NK_LAST="" scripts/run_targets.sh $(BUILD)/results/coverage \
	    $(TEST_TARGETS) | tail -n 1; \
	fi
	$(PYTHON) scripts/coverage.py --data $(COVERAGE_DAT) --out $(COVERAGE_BUILD) \
	  --exclude $(COVERAGE_EXCLUDE) --minimum $(COVERAGE_MIN) \
	  --expect $(filter-out test-top-loop test-top-axi_loop,$(TOP_TESTS)) $(COVERAGE_UNIT_RUNS)
