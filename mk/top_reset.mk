# ============================================================================
# top_reset.mk : port resets and late port clocks
# ============================================================================

# clock_start holds every port clock stopped through the first core reset
RESET_NAMES := reset_phase clock_start

$(eval $(call top_targets,$(RESET_NAMES),,$(RESET_NAMES),))

# Seed 3 draws other resets, phases, holds and port clock offsets
$(eval $(call top_target,reset_phase,default,-s3,3))

# Seed 5 places a receive reset inside the preamble of a GMII frame
$(eval $(call top_target,reset_phase,default,-s5,5))
