# ============================================================================
# top_timed.mk : full-load dispatch, clock steps and untimed look-ahead
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses. Every run here
# needs the full-size default build, and step_stamp also the host port.

TIMED_NAMES := step_load step_stamp lookahead step_sizes

define timed_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
TOP_CONFIG_test-top-$(1) := default
endef

$(foreach name,$(TIMED_NAMES),$(eval $(call timed_test_target,$(name))))

# BE offered at 150% or more of every egress port's line rate
.PHONY: test-dispatch-overload
test-dispatch-overload: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,dispatch_overload,$(TOP_BUILD)/default/dispatch_overload)

TOP_TESTS += test-dispatch-overload
TOP_CONFIG_test-dispatch-overload := default

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: dv/tests/nk_tb_step_tests.svh \
  dv/model/nk_model_order.svh
