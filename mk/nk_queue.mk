# ============================================================================
# nk_queue.mk : nk_queue and nk_egress unit test
# ============================================================================

UNIT_TESTS += test-nk_queue

NK_QUEUE_BUILD := $(BUILD)/nk_queue
NK_QUEUE_RTL   := $(shell grep -E '^rtl/(common/|nk_pkg|nk_queue|nk_egress)' $(RTL_F))
NK_QUEUE_TB    := $(wildcard dv/unit/nk_queue/tb_*_env.sv) dv/unit/nk_queue/tb_nk_queue.sv

NK_QUEUE_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
                   --x-initial unique --x-assign unique -O2 -j 2

$(NK_QUEUE_BUILD)/obj/Vtb_nk_queue: $(NK_QUEUE_RTL) $(NK_QUEUE_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_QUEUE_VFLAGS) $(COVERAGE_UNIT_VFLAGS) \
	  --Mdir $(@D) --top-module tb_nk_queue \
	  $(NK_QUEUE_RTL) $(NK_QUEUE_TB) > $(NK_QUEUE_BUILD)/build.log 2>&1 \
	  || (tail -40 $(NK_QUEUE_BUILD)/build.log; exit 1)

# A run that stops on an assertion prints no count, and is closed with one
# failed check so that the count stays the last line

.PHONY: test-nk_queue
test-nk_queue: $(NK_QUEUE_BUILD)/obj/Vtb_nk_queue
	$(call coverage_clear,nk_queue)
	@$< +verilator+rand+reset+2 +verilator+quiet $(call coverage_file,nk_queue) \
	  > $(NK_QUEUE_BUILD)/test.log 2>&1; status=$$?; \
	  grep -v '^- .*Verilog \$$finish' $(NK_QUEUE_BUILD)/test.log > $(NK_QUEUE_BUILD)/result.log; \
	  cat $(NK_QUEUE_BUILD)/result.log; \
	  if ! tail -n 1 $(NK_QUEUE_BUILD)/result.log | grep -q '^[0-9]* passed, [0-9]* failed$$'; then \
	    echo "0 passed, 1 failed"; exit 1; fi; \
	  test $$status -eq 0 && tail -n 1 $(NK_QUEUE_BUILD)/result.log | grep -q '^[0-9]* passed, 0 failed$$'
