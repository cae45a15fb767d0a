# ============================================================================
# common.mk : wrapper testbenches for rtl/common
# ============================================================================

UNIT_TESTS += test-common test-common-ram test-common-ram-tiled

COMMON_BUILD := $(BUILD)/common
COMMON_SEED  ?= 1
COMMON_RTL   := $(filter rtl/common/%,$(shell cat $(RTL_F)))
COMMON_DV    := dv/unit/common

COMMON_VFLAGS := --binary --timing -Wall --assert --x-initial unique --x-assign unique \
                 --timescale 1ns/1ps -j 2 lint/verilator_tb.vlt
COMMON_RUN    := +verilator+rand+reset+2 +verilator+seed+$(COMMON_SEED)

COMMON_FIFO_TB := $(COMMON_DV)/tb_fifo_agent.sv $(COMMON_DV)/tb_async_fifo_agent.sv \
                  $(COMMON_DV)/tb_sync_pulse_agent.sv $(COMMON_DV)/tb_nk_common.sv
COMMON_RAM_TB  := $(COMMON_DV)/tb_ram_agent.sv $(COMMON_DV)/tb_nk_ram.sv

# $(1) build name, $(2) top module, $(3) extra flags and files
define common_build
$(COMMON_BUILD)/$(1)/V$(2): $(COMMON_RTL) $(filter %.sv,$(3))
	@mkdir -p $(COMMON_BUILD)/$(1)
	$(VERILATOR) $(COMMON_VFLAGS) --top-module $(2) -Mdir $(COMMON_BUILD)/$(1) \
	  $(COMMON_RTL) $(3) > $(COMMON_BUILD)/$(1)/build.log 2>&1 \
	  || (tail -n 40 $(COMMON_BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call common_build,fifo,tb_nk_common,$(COMMON_FIFO_TB)))
$(eval $(call common_build,ram,tb_nk_ram,$(COMMON_RAM_TB)))
$(eval $(call common_build,ram_tiled,tb_nk_ram,+define+NK_RAM_TILED \
  $(COMMON_DV)/tb_macro_models.sv $(COMMON_RAM_TB)))

.PHONY: test-common test-common-ram test-common-ram-tiled

test-common: $(COMMON_BUILD)/fifo/Vtb_nk_common
	$< $(COMMON_RUN) 2>&1 | tee $(COMMON_BUILD)/fifo/test.log

test-common-ram: $(COMMON_BUILD)/ram/Vtb_nk_ram
	$< $(COMMON_RUN) 2>&1 | tee $(COMMON_BUILD)/ram/test.log

test-common-ram-tiled: $(COMMON_BUILD)/ram_tiled/Vtb_nk_ram
	$< $(COMMON_RUN) 2>&1 | tee $(COMMON_BUILD)/ram_tiled/test.log
