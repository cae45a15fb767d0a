# ============================================================================
# nk_sync.mk : synchronization unit test
# ============================================================================

UNIT_TESTS += test-nk_sync

NK_SYNC_BUILD := $(BUILD)/nk_sync
NK_SYNC_RTL   := $(shell grep -E '^rtl/(common/|nk_pkg|nk_sync)' $(RTL_F))
NK_SYNC_TB    := dv/unit/nk_sync/nk_sync_model_pkg.sv dv/unit/nk_sync/tb_nk_sync.sv
NK_SYNC_INC   := dv/unit/nk_sync/tb_nk_sync_tests.svh

# Runs as test:seed
NK_SYNC_RUNS := regs:1 regs:2 cs_threshold:1 int_threshold:1 cs_window:1 cs_window:2 \
                faulty_base:1 two_cliques:1 two_cliques_client:1 loss:1 loss_client:1 \
                k:1 thresh_k:1 short_collection:1 short_collection:2 midpoint:1 midpoint:2 midpoint:3 two_cliques:2 reset:1 random:1 random:2 \
                random:3 random:4 random:5 random:6 random:7 random:8 random:9 random:10 \
                random:11 random:12 random:50 ctrl:1 tentative_count:1 host_step:1 \
                late_close:1 bias:1 bias:2

NK_SYNC_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                  -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -j 2 -Idv/unit/nk_sync

$(NK_SYNC_BUILD)/Vtb_nk_sync: $(NK_SYNC_RTL) $(NK_SYNC_TB) $(NK_SYNC_INC)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_SYNC_VFLAGS) $(COVERAGE_UNIT_VFLAGS) \
	  --top-module tb_nk_sync --Mdir $(@D) \
	  $(NK_SYNC_RTL) $(NK_SYNC_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

# A run that stops early prints no count and adds one failure
.PHONY: test-nk_sync
test-nk_sync: $(NK_SYNC_BUILD)/Vtb_nk_sync
	$(call coverage_clear,nk_sync-*)
	@passed=0; failed=0; \
	for run in $(NK_SYNC_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(NK_SYNC_BUILD)/$$name.$$seed.log; \
	  $(NK_SYNC_BUILD)/Vtb_nk_sync +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +test=$$name +seed=$$seed $(call coverage_file,nk_sync-$$name-$$seed) \
	    > $$log 2>&1; status=$$?; \
	  grep -E '^(FAIL|%Error)' $$log | head -n 8; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "$$name seed $$seed: no result, exit status $$status"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  run_passed=$${line%% passed*}; run_failed=$${line#*passed, }; run_failed=$${run_failed%% failed}; \
	  if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
	  echo "$$name seed $$seed: $$line"; \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
