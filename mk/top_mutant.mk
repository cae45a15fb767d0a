# ============================================================================
# top_mutant.mk : directed top-level tests for surviving faults
# ============================================================================

# The schedule read-back walks both banks to their last entry, which the
# reduced build also holds
MUTANT_NAMES := sched_readback

$(eval $(call top_targets,$(MUTANT_NAMES),,,))
