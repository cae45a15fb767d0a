# ============================================================================
# top_dispatch.mk : schedule, TT dispatch and guard band tests
# ============================================================================

SCHED_FULL_NAMES        := window_edge sched_swap sched_swap_long_frame guard_long_be \
                           guard_never_fits guard_start_delay tt_stale tt_limit tt_sync_loss \
                           slew_dispatch tt_link_mc be_overload
SCHED_REDUCED_NAMES     :=
SCHED_MIN_NAMES         := window_edge guard_never_fits tt_stale tt_limit tt_sync_loss
SCHED_REDUCED_MIN_NAMES :=

$(eval $(call top_targets,$(SCHED_FULL_NAMES),$(SCHED_REDUCED_NAMES),$(SCHED_MIN_NAMES),$(SCHED_REDUCED_MIN_NAMES)))

# Dispatch target on the full-size build: the results file lands in
# build/verify/default/dispatch
.PHONY: test-dispatch
test-dispatch: $(TOP_BUILD)/default/Vnk_tb_top
	$(call top_run,$(TOP_BUILD)/default/Vnk_tb_top,dispatch,$(TOP_BUILD)/default/dispatch)

TOP_TESTS += test-dispatch
TOP_CONFIG_test-dispatch := default
