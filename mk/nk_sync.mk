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
                late_close:1 period_write:1 period_write:2 period_return:1 period_return:2 \
                bias:1 bias:2 step_back:1 step_back:2 step_wrap:1 step_wrap:2 \
                period_step:1 period_step:2

NK_SYNC_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                  -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -j 2 -Idv/unit/nk_sync

$(NK_SYNC_BUILD)/Vtb_nk_sync: $(NK_SYNC_RTL) $(NK_SYNC_TB) $(NK_SYNC_INC)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_SYNC_VFLAGS) $(COVERAGE_UNIT_VFLAGS) \
	  --top-module tb_nk_sync --Mdir $(@D) \
	  $(NK_SYNC_RTL) $(NK_SYNC_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

.PHONY: test-nk_sync
test-nk_sync: $(NK_SYNC_BUILD)/Vtb_nk_sync
	$(call coverage_clear,nk_sync-*)
	@scripts/unit_runs.sh $< $(NK_SYNC_BUILD) $(COVERAGE_DAT)/nk_sync $(NK_SYNC_RUNS)
