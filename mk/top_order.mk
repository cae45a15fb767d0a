# ============================================================================
# top_order.mk : service order, sustained load and learning tests
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

ORDER_NAMES     := order_dwrr order_strict order_rc sustained random_mix learn learn_age \
                   learn_host link_fault_load csr_sweep
ORDER_MIN_NAMES := order_strict sustained learn learn_host csr_sweep

ORDER_TB_INCLUDES := dv/model/nk_model_order.svh dv/tests/nk_tb_order.svh \
                     dv/tests/nk_tb_load.svh dv/tests/nk_tb_learn.svh \
                     dv/tests/nk_tb_fault_load.svh

$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: $(ORDER_TB_INCLUDES)

define order_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
endef

define order_min_target
.PHONY: test-top-$(1)-min
test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1)-min
endef

$(foreach name,$(ORDER_NAMES),$(eval $(call order_test_target,$(name))))
$(foreach name,$(ORDER_MIN_NAMES),$(eval $(call order_min_target,$(name))))

# The random mix draws its frames from the seed, so a second seed is a
# second test
.PHONY: test-top-random_mix-s2
test-top-random_mix-s2: TOP_SEED := 2
test-top-random_mix-s2: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,random_mix,$(TOP_BUILD)/default/random_mix-s2)

TOP_TESTS += test-top-random_mix-s2
