# ============================================================================
# common.mk : wrapper testbenches for rtl/common
# ============================================================================

UNIT_TESTS += test-common test-common-tiled test-common-ram test-common-ram-s11 test-common-ram-tiled

COMMON_BUILD := $(BUILD)/common
COMMON_SEED  ?= 1
COMMON_RTL   := $(filter rtl/common/%,$(shell cat $(RTL_F)))
COMMON_DV    := dv/unit/common

COMMON_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
                 --timescale 1ns/1ps -j 2 lint/verilator_tb.vlt
COMMON_RUN     = +verilator+rand+reset+2 +verilator+seed+$(COMMON_SEED) +verilator+quiet

COMMON_FIFO_TB := $(COMMON_DV)/tb_fifo_agent.sv $(COMMON_DV)/tb_async_fifo_agent.sv \
                  $(COMMON_DV)/tb_sync_pulse_agent.sv $(COMMON_DV)/tb_nk_common.sv
COMMON_RAM_TB  := $(COMMON_DV)/tb_ram_agent.sv $(COMMON_DV)/tb_nk_ram.sv

# $(1) build name, $(2) top module, $(3) extra flags and files
define common_build
$(COMMON_BUILD)/$(1)/V$(2): $(COMMON_RTL) $(filter %.sv,$(3))
	@mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) $$(COVERAGE_UNIT_VFLAGS) --top-module $(2) \
	  -Mdir $(COMMON_BUILD)/$(1) $(COMMON_RTL) $(3) > $(COMMON_BUILD)/$(1)/build.log 2>&1 \
	  || (tail -n 40 $(COMMON_BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call common_build,fifo,tb_nk_common,$(COMMON_FIFO_TB)))
$(eval $(call common_build,fifo_tiled,tb_nk_common,+define+NK_RAM_TILED \
  $(COMMON_DV)/tb_macro_models.sv $(COMMON_FIFO_TB)))
$(eval $(call common_build,ram,tb_nk_ram,$(COMMON_RAM_TB)))
$(eval $(call common_build,ram_tiled,tb_nk_ram,+define+NK_RAM_TILED \
  $(COMMON_DV)/tb_macro_models.sv $(COMMON_RAM_TB)))

# $(1) simulation binary, $(2) log, $(3) coverage data name. Verilator's own
# closing lines are dropped so that the count stays last, and a run that stops
# early is closed as a failure.
define common_run
	$(call coverage_clear,$(3))
	@$(1) $(COMMON_RUN) $(call coverage_file,$(3)) > $(2).raw 2>&1; status=$$?; \
	  grep -v -E '^- |%Fatal: tb_nk_|Verilog \$$stop|^Aborting' $(2).raw > $(2); cat $(2); \
	  if ! tail -n 1 $(2) | grep -q '^[0-9]* passed, [0-9]* failed$$'; then \
	    echo "0 passed, 1 failed"; exit 1; fi; \
	  test $$status -eq 0 && tail -n 1 $(2) | grep -q '^[0-9]* passed, 0 failed$$'
endef

.PHONY: test-common test-common-tiled test-common-ram test-common-ram-s11 test-common-ram-tiled

test-common: $(COMMON_BUILD)/fifo/Vtb_nk_common
	$(call common_run,$<,$(COMMON_BUILD)/fifo/test.log,common-fifo)

test-common-tiled: $(COMMON_BUILD)/fifo_tiled/Vtb_nk_common
	$(call common_run,$<,$(COMMON_BUILD)/fifo_tiled/test.log,common-fifo_tiled)

test-common-ram: $(COMMON_BUILD)/ram/Vtb_nk_ram
	$(call common_run,$<,$(COMMON_BUILD)/ram/test.log,common-ram)

# Seed 11 starts the early address flops of the 1-, 3,000- and 4,500-entry
# RAMs past their last entry. Both seeds run the same binary, so make
# prebuild builds it once, before CI starts the two runs side by side.
TEST_BINARIES += $(COMMON_BUILD)/ram/Vtb_nk_ram

test-common-ram-s11: COMMON_SEED := 11
test-common-ram-s11: $(COMMON_BUILD)/ram/Vtb_nk_ram
	$(call common_run,$<,$(COMMON_BUILD)/ram/test-s11.log,common-ram-s11)

test-common-ram-tiled: $(COMMON_BUILD)/ram_tiled/Vtb_nk_ram
	$(call common_run,$<,$(COMMON_BUILD)/ram_tiled/test.log,common-ram_tiled)
