# ============================================================================
# nk_time.mk : time base unit test
# ============================================================================

UNIT_TESTS += test-nk_time

NK_TIME_BUILD := $(BUILD)/nk_time
NK_TIME_RTL   := $(shell grep -E '^rtl/(nk_pkg|nk_time)\.sv' $(RTL_F))
NK_TIME_TB    := dv/unit/nk_time/tb_nk_time.sv

NK_TIME_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
                  -Wall -Wno-fatal -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -O2 -CFLAGS -O1 -j 2

$(NK_TIME_BUILD)/Vtb_nk_time: $(NK_TIME_RTL) $(NK_TIME_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(NK_TIME_VFLAGS) --top-module tb_nk_time --Mdir $(@D) \
	  $(NK_TIME_RTL) $(NK_TIME_TB) > $(@D)/build.log 2>&1 \
	  || (tail -n 40 $(@D)/build.log; echo "0 passed, 1 failed"; exit 1)

# A run that stops on an assertion prints no count and adds one failure
.PHONY: test-nk_time
test-nk_time: $(NK_TIME_BUILD)/Vtb_nk_time
	@$(NK_TIME_BUILD)/Vtb_nk_time +verilator+rand+reset+2 +verilator+quiet +seed=1 \
	  > $(NK_TIME_BUILD)/test.log 2>&1; status=$$?; \
	  grep -v '^- .*Verilog \$$finish' $(NK_TIME_BUILD)/test.log > $(NK_TIME_BUILD)/result.log; \
	  cat $(NK_TIME_BUILD)/result.log; \
	  if ! tail -n 1 $(NK_TIME_BUILD)/result.log | grep -q '^[0-9]* passed, [0-9]* failed$$'; then \
	    echo "0 passed, 1 failed"; exit 1; fi; \
	  test $$status -eq 0 && tail -n 1 $(NK_TIME_BUILD)/result.log | grep -q '^[0-9]* passed, 0 failed$$'
