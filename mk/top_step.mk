# ============================================================================
# top_step.mk : TT windows after long forward steps
# ============================================================================

STEP_WALK_NAMES := step_cycles step_walk

$(eval $(call top_targets,$(STEP_WALK_NAMES),,,))
