# ============================================================================
# nk_host.mk : host port unit test
# ============================================================================

UNIT_TESTS += test-nk_host

NK_HOST_BUILD := $(BUILD)/nk_host
NK_HOST_RTL   := $(shell grep -E '^rtl/(common/nk_ram|common/nk_fifo|nk_pkg|nk_host)' $(RTL_F))
NK_HOST_TB    := dv/unit/nk_host/tb_nk_host.sv

# Runs as test:seed
NK_HOST_RUNS := rx_writeback_error:1 rx_writeback_error:2 tx_read_error:1 tx_read_error:2 \
                rx_fetch_wait:1 rx_fetch_wait:2 rx_link_return:1 rx_link_return:2 \
                rx_begun_limit:1 rx_begun_limit:2

NK_HOST_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                  -Wall -Wno-fatal -Wno-UNUSEDPARAM -O2 -CFLAGS -O1 -j 2

$(NK_HOST_BUILD)/Vtb_nk_host: $(NK_HOST_RTL) $(NK_HOST_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_HOST_VFLAGS) --top-module tb_nk_host --Mdir $(@D) \
	  $(NK_HOST_RTL) $(NK_HOST_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

.PHONY: test-nk_host
test-nk_host: $(NK_HOST_BUILD)/Vtb_nk_host
	@scripts/unit_runs.sh $< $(NK_HOST_BUILD) "" $(NK_HOST_RUNS)
