# ============================================================================
# top_plan.mk : long-gap RC service and window swap tests
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

PLAN_NAMES     := rc_long_gap window_swap
PLAN_MIN_NAMES := rc_long_gap window_swap

PLAN_TB_INCLUDES := dv/model/nk_model_plan.svh dv/tests/nk_tb_plan_tests.svh

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: $(PLAN_TB_INCLUDES)

define plan_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
endef

define plan_min_target
.PHONY: test-top-$(1)-min
test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1)-min
endef

$(foreach name,$(PLAN_NAMES),$(eval $(call plan_test_target,$(name))))
$(foreach name,$(PLAN_MIN_NAMES),$(eval $(call plan_min_target,$(name))))
