# ============================================================================
# units.mk : layout units and their reduced sizes
# ============================================================================

# The whole chip is about 1.45 million cells, so it is laid out unit by unit,
# each under 40,000 cells. Units not listed here keep their default size.
NK_LAYOUT_UNITS := nk_mac_xgmii nk_mac_gmii nk_ingress nk_lookup nk_buffer nk_queue \
                   nk_egress nk_sched nk_time nk_sync nk_hostport nk_csr

NK_MODULE_nk_mac_xgmii := nk_mac
NK_MODULE_nk_mac_gmii  := nk_mac

NK_PARAMS_nk_mac_xgmii := GMII 0
NK_PARAMS_nk_mac_gmii  := GMII 1
NK_PARAMS_nk_ingress   := NUM_VLS 64
NK_PARAMS_nk_lookup    := NUM_VLS 64 BE_TABLE_SETS 16
NK_PARAMS_nk_buffer    := NUM_CELLS 256
NK_PARAMS_nk_queue     := NUM_VLS 64 NUM_CELLS 256
NK_PARAMS_nk_egress    := NUM_VLS 64
NK_PARAMS_nk_sched     := SCHED_DEPTH 16

# These units have more pins than the edge of their core holds at the
# default pin spacing of two tracks on M4 and M5 (nk_buffer has 9,178 pins
# on an 816 um edge), so their pins also use M6 and M7. The spacing stays at
# two tracks, because the clock pin of nk_sync left metal spacing violations
# with its neighbours one track apart.
NK_DENSE_PINS := nk_buffer nk_ingress nk_lookup nk_egress nk_sched nk_sync

# Unit pins that are pins of the chip keep the timing of the whole-chip
# constraints. The core reset reaches every unit straight from its pin.
NK_CHIP_PINS              := i_rst_n
NK_CHIP_PINS_nk_mac       := i_phy_link_up
NK_CHIP_PINS_nk_mac_xgmii := i_phy_link_up
NK_CHIP_PINS_nk_mac_gmii  := i_phy_link_up
NK_CHIP_PINS_nk_hostport  := i_axi_* o_axi_*
NK_CHIP_PINS_nk_csr       := i_axil_* o_axil_* o_irq
