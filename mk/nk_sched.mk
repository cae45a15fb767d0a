# ============================================================================
# nk_sched.mk : schedule unit test across clock steps
# ============================================================================

UNIT_TESTS += test-nk_sched

NK_SCHED_BUILD := $(BUILD)/nk_sched
NK_SCHED_RTL   := $(shell grep -E '^rtl/(common/|nk_pkg|nk_sched)' $(RTL_F))
NK_SCHED_TB    := dv/unit/nk_sched/tb_nk_sched.sv

# Runs as test:seed
NK_SCHED_RUNS := case:1 random:1 random:2 random:3 random:4 random:5 random:6 random:7 \
                 random:8

NK_SCHED_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                   --timescale 1ns/1ps -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -j 2

$(NK_SCHED_BUILD)/Vtb_nk_sched: $(NK_SCHED_RTL) $(NK_SCHED_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_SCHED_VFLAGS) --top-module tb_nk_sched --Mdir $(@D) \
	  $(NK_SCHED_RTL) $(NK_SCHED_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

# A run that stops early prints no count and adds one failure
.PHONY: test-nk_sched
test-nk_sched: $(NK_SCHED_BUILD)/Vtb_nk_sched
	@passed=0; failed=0; \
	for run in $(NK_SCHED_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; log=$(NK_SCHED_BUILD)/$$name.$$seed.log; \
	  $(NK_SCHED_BUILD)/Vtb_nk_sched +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +test=$$name +seed=$$seed > $$log 2>&1; status=$$?; \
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
