# ============================================================================
# top_order.mk : service order, sustained load and learning tests
# ============================================================================

ORDER_FULL_NAMES        := order_dwrr order_strict order_rc sustained random_mix learn learn_age \
                           learn_host link_fault_load csr_sweep
ORDER_REDUCED_NAMES     :=
ORDER_MIN_NAMES         := order_strict sustained learn learn_host csr_sweep
ORDER_REDUCED_MIN_NAMES :=

$(eval $(call top_targets,$(ORDER_FULL_NAMES),$(ORDER_REDUCED_NAMES),$(ORDER_MIN_NAMES),$(ORDER_REDUCED_MIN_NAMES)))

# The random mix draws its frames from the seed, so a second seed is a
# second test
$(eval $(call top_target,random_mix,default,-s2,2))

# The random mix on a 4,096-cell buffer, where the oversubscribed ports fill
# the BE and RC quotas and the model predicts each quota drop
$(eval $(call top_target,random_mix,$(TOP_REDUCED_BUILD),-reduced,))
