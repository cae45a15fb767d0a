# ============================================================================
# top_guard.mk : guard band across clock steps and at its margin
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

GUARD_NAMES     := guard_step guard_margin step_staged
GUARD_MIN_NAMES := guard_step

GUARD_TB_INCLUDES := dv/model/nk_guard_model.svh dv/tests/nk_tb_guard_tests.svh

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: $(GUARD_TB_INCLUDES)

define guard_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
endef

define guard_min_target
.PHONY: test-top-$(1)-min
test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1)-min
endef

$(foreach name,$(GUARD_NAMES),$(eval $(call guard_test_target,$(name))))
$(foreach name,$(GUARD_MIN_NAMES),$(eval $(call guard_min_target,$(name))))
