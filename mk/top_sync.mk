# ============================================================================
# top_sync.mk : synchronization unit tests at the chip pins
# ============================================================================

SYNC_TOP_NAMES := sync_period

$(eval $(call top_targets,$(SYNC_TOP_NAMES),,,))

# Seed 3 draws another time in INTEGRATE, write instants and shorter period
$(eval $(call top_target,sync_period,default,-s3,3))
