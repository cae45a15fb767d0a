# ============================================================================
# top_fault.mk : fault record times with local time ahead
# ============================================================================

FAULT_TIME_NAMES := fault_time

$(eval $(call top_targets,$(FAULT_TIME_NAMES),,$(FAULT_TIME_NAMES),))
