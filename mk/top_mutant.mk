# ============================================================================
# top_mutant.mk : directed top-level tests for surviving faults
# ============================================================================

# The schedule read-back walks both banks to their last entry, which the
# reduced build also holds
MUTANT_NAMES := sched_readback

$(eval $(call top_targets,$(MUTANT_NAMES),,,))

# ----------------------------------------------------------------------------
# Builds of the named tests
# ----------------------------------------------------------------------------

# One line per top-level target: the target, its build and that build's
# binary
.PHONY: mutant-builds
mutant-builds:
	@$(foreach target,$(TOP_TESTS),$(if $(TOP_CONFIG_$(target)),\
	  echo "$(target) $(TOP_CONFIG_$(target)) $(TOP_BUILD)/$(TOP_CONFIG_$(target))/Vnk_tb_top";))
