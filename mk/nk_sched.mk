# ============================================================================
# nk_sched.mk : schedule unit test across clock steps
# ============================================================================

UNIT_TESTS += test-nk_sched

NK_SCHED_BUILD := $(BUILD)/nk_sched
NK_SCHED_RTL   := $(shell grep -E '^rtl/(common/|nk_pkg|nk_sched)' $(RTL_F))
NK_SCHED_TB    := dv/unit/nk_sched/tb_nk_sched.sv

# Runs as test:seed
NK_SCHED_RUNS := case:1 random:1 random:2 random:3 random:4 random:5 random:6 random:7 \
                 random:8 bound:1 bound:2 dense:1 dense:2 dense:3 edge:1

NK_SCHED_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                   --timescale 1ns/1ps -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -j 2

$(NK_SCHED_BUILD)/Vtb_nk_sched: $(NK_SCHED_RTL) $(NK_SCHED_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_SCHED_VFLAGS) --top-module tb_nk_sched --Mdir $(@D) \
	  $(NK_SCHED_RTL) $(NK_SCHED_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

.PHONY: test-nk_sched
test-nk_sched: $(NK_SCHED_BUILD)/Vtb_nk_sched
	@scripts/unit_runs.sh $< $(NK_SCHED_BUILD) "" $(NK_SCHED_RUNS)
