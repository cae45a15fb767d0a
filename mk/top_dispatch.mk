# ============================================================================
# top_dispatch.mk : schedule, TT dispatch and guard band tests
# ============================================================================

# Read after top.mk, whose build rules and run macro it uses

SCHED_NAMES     := window_edge sched_swap sched_swap_long_frame guard_long_be \
                   guard_never_fits guard_start_delay tt_stale tt_limit tt_sync_loss \
                   slew_dispatch tt_link_mc be_overload
SCHED_MIN_NAMES := window_edge guard_never_fits tt_stale tt_limit tt_sync_loss

define sched_test_target
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BUILD)/default/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,$(1),$(TOP_BUILD)/default/$(1))

TOP_TESTS += test-top-$(1)
endef

define sched_min_target
.PHONY: test-top-$(1)-min
test-top-$(1)-min: $(TOP_BUILD)/min/Vnk_tb_top
	$$(call top_run,$(TOP_BUILD)/min/Vnk_tb_top,$(1),$(TOP_BUILD)/min/$(1))

TOP_TESTS += test-top-$(1)-min
endef

$(foreach name,$(SCHED_NAMES),$(eval $(call sched_test_target,$(name))))
$(foreach name,$(SCHED_MIN_NAMES),$(eval $(call sched_min_target,$(name))))

# Dispatch target: the results file lands in build/verify/default/dispatch
.PHONY: test-dispatch
test-dispatch: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,dispatch,$(TOP_BUILD)/default/dispatch)

TOP_TESTS += test-dispatch

# The schedule tests are included into the test program, so both builds follow them
$(TOP_BUILD)/default/Vnk_tb_top $(TOP_BUILD)/min/Vnk_tb_top: dv/tests/nk_tb_dispatch.svh
