# ============================================================================
# top_mac.mk : MAC tests at the chip pins
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

MAC_NAMES := mac_tx_short

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: dv/tests/nk_tb_mac_tests.svh

define mac_test_targets
.PHONY: test-top-$(1) test-top-$(1)-min
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1) test-top-$(1)-min
endef

$(foreach name,$(MAC_NAMES),$(eval $(call mac_test_targets,$(name))))
