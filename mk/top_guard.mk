# ============================================================================
# top_guard.mk : guard band across clock steps and at its margin
# ============================================================================

GUARD_NAMES     := guard_step guard_margin guard_drr step_staged dstart_load
GUARD_MIN_NAMES := guard_step

$(eval $(call top_targets,$(GUARD_NAMES),,$(GUARD_MIN_NAMES),))
