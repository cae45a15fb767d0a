# ============================================================================
# top_plan.mk : long-gap RC service and window swap tests
# ============================================================================

PLAN_FULL_NAMES        := rc_long_gap window_swap rc_held
PLAN_REDUCED_NAMES     :=
PLAN_MIN_NAMES         := rc_long_gap window_swap
PLAN_REDUCED_MIN_NAMES :=

$(eval $(call top_targets,$(PLAN_FULL_NAMES),$(PLAN_REDUCED_NAMES),$(PLAN_MIN_NAMES),$(PLAN_REDUCED_MIN_NAMES)))
