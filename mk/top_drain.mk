# ============================================================================
# top_drain.mk : queue drain across short link downs
# ============================================================================

DRAIN_NAMES := drain_rc_be drain_tt drain_repeat

$(eval $(call top_targets,$(DRAIN_NAMES),,$(DRAIN_NAMES),))

# Port 8 exists only in the full build
$(eval $(call top_targets,drain_host,,,))
