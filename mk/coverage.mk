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
COVERAGE_TOP_BINARIES := $(BUILD)/verify/default/Vnk_tb_top $(BUILD)/verify/min/Vnk_tb_top

# The coverage set-up of the model is one long cold function per split, which
# gcc took over twenty minutes to compile at -O1. The cold files are compiled
# unoptimized, as Verilator intends, and the rest stays at -O1.
COVERAGE_OPT := -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1"

$(COVERAGE_TOP_BINARIES): TOP_VFLAGS := $(filter-out -CFLAGS -O1,$(TOP_VFLAGS)) $(COVERAGE_OPT) \
  $(COVERAGE_VFLAGS) $(COVERAGE_SV) $(abspath $(COVERAGE_EXIT)) -LDFLAGS -Wl,--wrap=exit
$(COVERAGE_TOP_BINARIES): $(COVERAGE_SV) $(COVERAGE_EXIT)

# ----------------------------------------------------------------------------
# Unit testbenches, in runs of their own
# ----------------------------------------------------------------------------

# The unit test recipes fix their own run options, so the units are built
# again with counters and run here with the same seeds. These targets collect
# data only; the test targets give the verdicts.
COVERAGE_UNITS := coverage-common coverage-nk_buffer coverage-nk_queue coverage-nk_lookup \
                  coverage-nk_sync

COVERAGE_UNIT_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                        -Wno-fatal -Wno-lint -Wno-style -O2 -j 2 $(COVERAGE_OPT) \
                        $(COVERAGE_VFLAGS)

# $(1) build folder, $(2) top module, $(3) sources and flags
define coverage_unit_build
$(COVERAGE_BUILD)/$(1)/V$(2): $(filter %.sv,$(3)) $(COVERAGE_SV)
	@mkdir -p $(COVERAGE_BUILD)/$(1)
	$(VERILATOR) $(COVERAGE_UNIT_VFLAGS) --top-module $(2) -Mdir $(COVERAGE_BUILD)/$(1) \
	  $(3) $(COVERAGE_SV) > $(COVERAGE_BUILD)/$(1)/build.log 2>&1 \
	  || (tail -n 40 $(COVERAGE_BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call coverage_unit_build,fifo,tb_nk_common,--timescale 1ns/1ps $(COMMON_RTL) \
  $(COMMON_FIFO_TB)))
$(eval $(call coverage_unit_build,ram,tb_nk_ram,--timescale 1ns/1ps $(COMMON_RTL) \
  $(COMMON_RAM_TB)))
$(eval $(call coverage_unit_build,ram_tiled,tb_nk_ram,--timescale 1ns/1ps +define+NK_RAM_TILED \
  $(COMMON_RTL) $(COMMON_DV)/tb_macro_models.sv $(COMMON_RAM_TB)))
$(eval $(call coverage_unit_build,nk_buffer_256,tb_nk_buffer,-GNUM_CELLS=256 \
  $(NK_BUFFER_RTL) $(NK_BUFFER_TB)))
$(eval $(call coverage_unit_build,nk_buffer_16384,tb_nk_buffer,-GNUM_CELLS=16384 \
  $(NK_BUFFER_RTL) $(NK_BUFFER_TB)))
$(eval $(call coverage_unit_build,nk_queue,tb_nk_queue,$(NK_QUEUE_RTL) $(NK_QUEUE_TB)))
$(eval $(call coverage_unit_build,nk_lookup,nk_lookup_tb,$(NK_LOOKUP_RTL) $(NK_LOOKUP_TB)))
$(eval $(call coverage_unit_build,nk_lookup_min,nk_lookup_tb,-GEN_LEARNING=0 \
  $(NK_LOOKUP_RTL) $(NK_LOOKUP_TB)))
$(eval $(call coverage_unit_build,nk_sync,tb_nk_sync,-Idv/unit/nk_sync $(NK_SYNC_RTL) \
  $(NK_SYNC_TB)))

$(COVERAGE_BUILD)/nk_sync/Vtb_nk_sync: $(NK_SYNC_INC)

# $(1) binary, $(2) data file name, $(3) run options. A run that fails still
# gives its data; only a missing data file fails the target.
define coverage_unit_run
	@mkdir -p $(COVERAGE_DAT)
	@rm -f $(COVERAGE_DAT)/$(strip $(2)).dat
	-@$(strip $(1)) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(COVERAGE_DAT)/$(strip $(2)).dat $(3) \
	  > $(COVERAGE_BUILD)/$(strip $(2)).log 2>&1
	@test -s $(COVERAGE_DAT)/$(strip $(2)).dat || (echo "no coverage data from $(strip $(2))"; exit 1)

endef

.PHONY: coverage coverage-units $(COVERAGE_UNITS)

coverage-common: $(COVERAGE_BUILD)/fifo/Vtb_nk_common $(COVERAGE_BUILD)/ram/Vtb_nk_ram \
                 $(COVERAGE_BUILD)/ram_tiled/Vtb_nk_ram
	$(call coverage_unit_run,$(COVERAGE_BUILD)/fifo/Vtb_nk_common,common-fifo,\
	  +verilator+seed+$(COMMON_SEED))
	$(call coverage_unit_run,$(COVERAGE_BUILD)/ram/Vtb_nk_ram,common-ram,\
	  +verilator+seed+$(COMMON_SEED))
	$(call coverage_unit_run,$(COVERAGE_BUILD)/ram_tiled/Vtb_nk_ram,common-ram_tiled,\
	  +verilator+seed+$(COMMON_SEED))

coverage-nk_buffer: $(COVERAGE_BUILD)/nk_buffer_256/Vtb_nk_buffer \
                    $(COVERAGE_BUILD)/nk_buffer_16384/Vtb_nk_buffer
	$(foreach run,$(NK_BUFFER_RUNS),$(call coverage_unit_run,\
	  $(COVERAGE_BUILD)/nk_buffer_$(word 1,$(subst :, ,$(run)))/Vtb_nk_buffer,\
	  nk_buffer-$(subst :,-,$(run)),+verilator+seed+$(word 2,$(subst :, ,$(run))) \
	  +seed=$(word 2,$(subst :, ,$(run))) +frames=$(NK_BUFFER_FRAMES)))

coverage-nk_queue: $(COVERAGE_BUILD)/nk_queue/Vtb_nk_queue
	$(call coverage_unit_run,$<,nk_queue,)

coverage-nk_lookup: $(COVERAGE_BUILD)/nk_lookup/Vnk_lookup_tb \
                    $(COVERAGE_BUILD)/nk_lookup_min/Vnk_lookup_tb
	$(call coverage_unit_run,$(COVERAGE_BUILD)/nk_lookup/Vnk_lookup_tb,nk_lookup,\
	  +seed=$(NK_LOOKUP_SEED))
	$(call coverage_unit_run,$(COVERAGE_BUILD)/nk_lookup_min/Vnk_lookup_tb,nk_lookup-min,\
	  +seed=$(NK_LOOKUP_SEED))

coverage-nk_sync: $(COVERAGE_BUILD)/nk_sync/Vtb_nk_sync
	$(foreach run,$(NK_SYNC_RUNS),$(call coverage_unit_run,$<,\
	  nk_sync-$(subst :,-,$(run)),+verilator+seed+$(word 2,$(subst :, ,$(run))) \
	  +test=$(word 1,$(subst :, ,$(run))) +seed=$(word 2,$(subst :, ,$(run)))))

coverage-units: $(COVERAGE_UNITS)

# ----------------------------------------------------------------------------
# Merge and report
# ----------------------------------------------------------------------------

# Inside make ci the runs have already written their data. Alone, the target
# runs the unit coverage targets and the top-level tests first.
coverage:
	@if [ -z "$${NK_TEST_STATUS:-}" ]; then \
	  MAKE="$(MAKE)" NK_LAST="" scripts/run_targets.sh $(BUILD)/results/coverage \
	    $(COVERAGE_UNITS) $(TOP_TESTS) | tail -n 1; \
	fi
	$(PYTHON) scripts/coverage.py --data $(COVERAGE_DAT) --out $(COVERAGE_BUILD) \
	  --exclude $(COVERAGE_EXCLUDE) --minimum $(COVERAGE_MIN) \
	  --expect $(filter-out test-top-loop test-top-axi_loop,$(TOP_TESTS)) \
	  $(subst coverage-,,$(COVERAGE_UNITS))
