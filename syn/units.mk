# ============================================================================
# units.mk : layout units, their sizes and their sub-units
# ============================================================================

# The whole chip is about 1.5 million cells, so it is laid out unit by unit,
# each under 40,000 cells. Units not listed here keep their default size.
NK_LAYOUT_UNITS := nk_mac_xgmii nk_mac_gmii nk_ingress nk_lookup nk_buffer nk_queue \
                   nk_egress nk_sched nk_time nk_sync nk_hostport nk_csr

# ============================================================================
# Sub-unit layouts
# ============================================================================

# A unit still over the layout size at a size that keeps its macros is laid
# out as the layouts below. The rest of a unit is its top with the other
# layouts as black boxes, whose pins become pins of the rest.
NK_LAYOUTS_nk_ingress  := nk_ingress_port nk_ingress_rest
NK_LAYOUTS_nk_buffer   := nk_buf_write nk_buffer_rest
NK_LAYOUTS_nk_egress   := nk_egress_guard nk_egress_tt nk_egress_rest
NK_LAYOUTS_nk_sched    := nk_sched_port nk_sched_rest
NK_LAYOUTS_nk_hostport := nk_host_tx nk_host_rx nk_host_desc nk_hostport_rest
NK_LAYOUTS_nk_csr      := nk_csr_stats_port nk_csr_stats_rest nk_csr_rest

NK_LAYOUTS := $(foreach unit,$(NK_LAYOUT_UNITS),$(or $(NK_LAYOUTS_$(unit)),$(unit)))

NK_MODULE_nk_mac_xgmii      := nk_mac
NK_MODULE_nk_mac_gmii       := nk_mac
NK_MODULE_nk_ingress_rest   := nk_ingress
NK_MODULE_nk_buffer_rest    := nk_buffer
NK_MODULE_nk_egress_rest    := nk_egress
NK_MODULE_nk_sched_rest     := nk_sched
NK_MODULE_nk_hostport_rest  := nk_hostport
NK_MODULE_nk_csr_stats_rest := nk_csr_stats
NK_MODULE_nk_csr_rest       := nk_csr

NK_BLACKBOXES_nk_ingress_rest   := nk_ingress_port
NK_BLACKBOXES_nk_buffer_rest    := nk_buf_write
NK_BLACKBOXES_nk_egress_rest    := nk_egress_guard nk_egress_tt
NK_BLACKBOXES_nk_sched_rest     := nk_sched_port
NK_BLACKBOXES_nk_hostport_rest  := nk_host_tx nk_host_rx nk_host_desc
NK_BLACKBOXES_nk_csr_stats_rest := nk_csr_stats_port
NK_BLACKBOXES_nk_csr_rest       := nk_csr_stats

# ============================================================================
# Build parameters and layout sizes
# ============================================================================

# One port of nk_egress and nk_sched is laid out, port 0 (XGMII), with the
# parameters that the unit gives that port
NK_PARAMS_nk_mac_xgmii    := GMII 0
NK_PARAMS_nk_mac_gmii     := GMII 1
NK_PARAMS_nk_egress_guard := GMII 0 T_FIX_NS 37
NK_PARAMS_nk_egress_tt    := PORT_ID 0 GMII 0 T_FIX_PS 36400 T_FIX_NS 37
NK_PARAMS_nk_sched_port   := PORT_ID 0 GMII 0

# Every array that is a macro at full size stays one at the layout size, so
# each array over 4,096 bits keeps that many bits or more. The smallest are
# the policing state (NUM_VLS x 64 bits), the TT queue table (NUM_VLS x 52),
# the reference counts (NUM_CELLS x 4), the free list (NUM_CELLS x
# log2(NUM_CELLS)), the learning table (BE_TABLE_SETS x 272) and a schedule
# bank (SCHED_DEPTH x 77).
NK_SIZE_nk_ingress      := NUM_VLS 128
NK_SIZE_nk_ingress_rest := NUM_VLS 128
NK_SIZE_nk_lookup       := NUM_VLS 64 BE_TABLE_SETS 16
NK_SIZE_nk_buffer       := NUM_CELLS 2048
NK_SIZE_nk_buf_write    := NUM_CELLS 2048
NK_SIZE_nk_buffer_rest  := NUM_CELLS 2048
NK_SIZE_nk_queue        := NUM_VLS 128 NUM_CELLS 256
NK_SIZE_nk_egress       := NUM_VLS 128
NK_SIZE_nk_egress_rest  := NUM_VLS 128
NK_SIZE_nk_sched        := SCHED_DEPTH 64
NK_SIZE_nk_sched_port   := SCHED_DEPTH 64
NK_SIZE_nk_sched_rest   := SCHED_DEPTH 64

# ============================================================================
# Pins
# ============================================================================

# These units have more pins than the edge of their core holds at the
# default pin spacing of two tracks on M4 and M5 (nk_buffer has 9,178 pins
# on an 816 um edge), so their pins also use M6 and M7. The spacing stays at
# two tracks, because the clock pin of nk_sync left metal spacing violations
# with its neighbours one track apart.
NK_DENSE_PINS := nk_buffer nk_ingress nk_lookup nk_egress nk_sched nk_sync nk_buf_write nk_buffer_rest \
                 nk_ingress_rest nk_egress_tt nk_egress_rest nk_sched_rest \
                 nk_csr_stats_rest nk_csr_rest nk_hostport_rest

# Layouts with many macros, which get wider channels between them
NK_MACRO_ROOM := nk_lookup nk_buffer_rest nk_egress_tt nk_egress_rest

# Layouts whose pins, not their cells, set the size of the core. Its edge
# holds about 18 pins per um on M4 to M7 at two tracks, and the utilization
# below leaves at least 15% to spare (nk_buf_write has 6,707 pins and 2,150
# um2 of cells, nk_ingress_rest 11,699 pins and 4,520 um2, nk_sched_rest
# 3,258 pins and 452 um2).
NK_UTILIZATION_nk_buf_write    := 18
NK_UTILIZATION_nk_ingress_rest := 2
NK_UTILIZATION_nk_sched_rest   := 3

# Unit pins that are pins of the chip keep the timing of the whole-chip
# constraints. The core reset of a unit comes from its own stage flop in
# nk_top, so it is timed as a pin between units, with a quarter of the
# period outside the unit (syn/constraint.sdc).
NK_CHIP_PINS                  :=
NK_CHIP_PINS_nk_mac           := i_phy_link_up
NK_CHIP_PINS_nk_mac_xgmii     := i_phy_link_up
NK_CHIP_PINS_nk_mac_gmii      := i_phy_link_up
NK_CHIP_PINS_nk_hostport      := i_axi_* o_axi_*
NK_CHIP_PINS_nk_hostport_rest := i_axi_* o_axi_*
NK_CHIP_PINS_nk_host_tx       := i_r_*
NK_CHIP_PINS_nk_host_rx       := o_aw* i_aw_ready o_w_* i_w_ready i_b_*
NK_CHIP_PINS_nk_host_desc     := i_r_*
NK_CHIP_PINS_nk_csr           := i_axil_* o_axil_* o_irq
NK_CHIP_PINS_nk_csr_rest      := i_axil_* o_axil_* o_irq
