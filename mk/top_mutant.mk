# ============================================================================
# top_mutant.mk : directed top-level tests for surviving faults
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

MUTANT_TOP_NAMES := sched_readback

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: dv/tests/nk_tb_mutant_tests.svh

define mutant_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
endef

$(foreach name,$(MUTANT_TOP_NAMES),$(eval $(call mutant_test_target,$(name))))
