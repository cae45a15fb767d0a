# ============================================================================
# top_mac.mk : MAC tests at the chip pins
# ============================================================================

MAC_NAMES := mac_tx_short

$(eval $(call top_targets,$(MAC_NAMES),,$(MAC_NAMES),))
