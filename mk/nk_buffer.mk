# ============================================================================
# nk_buffer.mk : shared buffer unit test
# ============================================================================

UNIT_TESTS += test-nk_buffer

NK_BUFFER_BUILD := $(BUILD)/nk_buffer
NK_BUFFER_RTL   := $(shell grep -E '^rtl/(common/nk_ram|common/nk_fifo|nk_pkg|nk_buffer|nk_buf_|nk_secded)' $(RTL_F))
NK_BUFFER_TB    := dv/unit/nk_buffer/nk_buffer_model_pkg.sv dv/unit/nk_buffer/tb_nk_buffer.sv

# Runs as size:seed, the small size for pressure on the free list
NK_BUFFER_SIZES  := 256 16384
NK_BUFFER_RUNS   := 256:1 256:2 256:3 16384:1
NK_BUFFER_FRAMES := 3000

NK_BUFFER_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
                    -O2 -j 2 lint/verilator_waivers.vlt lint/verilator_tb.vlt

$(NK_BUFFER_BUILD)/%/Vtb_nk_buffer: $(NK_BUFFER_RTL) $(NK_BUFFER_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_BUFFER_VFLAGS) $(COVERAGE_UNIT_VFLAGS) -GNUM_CELLS=$* \
	  --top-module tb_nk_buffer --Mdir $(@D) \
	  $(NK_BUFFER_RTL) $(NK_BUFFER_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

# A run that stops on an assertion prints no count and adds one failure
.PHONY: test-nk_buffer
test-nk_buffer: $(foreach size,$(NK_BUFFER_SIZES),$(NK_BUFFER_BUILD)/$(size)/Vtb_nk_buffer)
	$(call coverage_clear,nk_buffer-*)
	@passed=0; failed=0; \
	for run in $(NK_BUFFER_RUNS); do \
	  size=$${run%%:*}; seed=$${run##*:}; log=$(NK_BUFFER_BUILD)/$$size/seed$$seed.log; \
	  $(NK_BUFFER_BUILD)/$$size/Vtb_nk_buffer +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +frames=$(NK_BUFFER_FRAMES) $(call coverage_file,nk_buffer-$$size-$$seed) \
	    > $$log 2>&1; status=$$?; \
	  grep -E '^(FAIL|%Error|nk_buffer:)' $$log | head -n 30; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
	  if [ -z "$$line" ]; then \
	    echo "NUM_CELLS $$size seed $$seed: no result, exit status $$status"; \
	    failed=$$((failed + 1)); continue; \
	  fi; \
	  run_passed=$${line%% passed*}; run_failed=$${line#*passed, }; run_failed=$${run_failed%% failed}; \
	  if [ $$status -ne 0 ] && [ $$run_failed -eq 0 ]; then run_failed=1; fi; \
	  echo "NUM_CELLS $$size seed $$seed: $$line"; \
	  passed=$$((passed + run_passed)); failed=$$((failed + run_failed)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
