# ============================================================================
# link.mk : link fault, receive crossing and timestamp tests
# ============================================================================

LINK_NAMES := link_fault rx_overflow rx_ts_rate

$(eval $(call top_targets,$(LINK_NAMES),,$(LINK_NAMES),))
