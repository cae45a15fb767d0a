# ============================================================================
# link.mk : link fault, receive crossing and timestamp tests
# ============================================================================

# Read before top.mk, which defines the run macro used in the recipes
LINK_NAMES := link_fault rx_overflow rx_ts_rate

$(BUILD)/verify/default/Vnk_tb_top $(BUILD)/verify/min/Vnk_tb_top: dv/tests/nk_tb_link_tests.svh

define link_test_targets
.PHONY: test-top-$(1) test-top-$(1)-min
test-top-$(1): $(BUILD)/verify/default/Vnk_tb_top
	$$(call top_run,$(BUILD)/verify/default/Vnk_tb_top,$(1),$(BUILD)/verify/default/$(1))

test-top-$(1)-min: $(BUILD)/verify/min/Vnk_tb_top
	$$(call top_run,$(BUILD)/verify/min/Vnk_tb_top,$(1),$(BUILD)/verify/min/$(1))

TOP_TESTS += test-top-$(1) test-top-$(1)-min
endef

$(foreach name,$(LINK_NAMES),$(eval $(call link_test_targets,$(name))))
