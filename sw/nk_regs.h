/* ============================================================================
 * nk_regs.h : Nickeline-TTE register map for software
 * ============================================================================ */

#ifndef NK_REGS_H
#define NK_REGS_H

/* ============================================================================
 * Sizes
 * ============================================================================ */

#define NK_NUM_NET_PORTS          8
#define NK_NUM_PORTS              9
#define NK_HOST_PORT              8

/* ============================================================================
 * Global registers
 * ============================================================================ */

#define NK_REG_ID                 0x000000u
#define NK_REG_BUILD              0x000004u
#define NK_REG_CTRL               0x000008u
#define NK_REG_STATUS             0x00000Cu
#define NK_REG_CT_MARKER          0x000010u
#define NK_REG_IRQ_CAUSE          0x000014u
#define NK_REG_IRQ_MASK           0x000018u
#define NK_REG_LINK_STATUS        0x00001Cu
#define NK_REG_FAULT_STATUS       0x000020u
#define NK_REG_FAULT_POP          0x000024u
#define NK_REG_FAULT_TIME_LO      0x000028u
#define NK_REG_FAULT_TIME_HI      0x00002Cu
#define NK_REG_FAULT_INFO         0x000030u
#define NK_REG_ECC_CORRECTED      0x000034u
#define NK_REG_ECC_DOUBLE         0x000038u
#define NK_REG_STATS_CLEAR        0x00003Cu

#define NK_ID_VALUE               0x4E4B5454u

/* BUILD */
#define NK_BUILD_LEARNING         (1u << 0)
#define NK_BUILD_HOSTPORT         (1u << 1)
#define NK_BUILD_RC_POLICING      (1u << 2)
#define NK_BUILD_RESIDENCE        (1u << 3)
#define NK_BUILD_STATISTICS       (1u << 4)
#define NK_BUILD_PORT_GMII_SHIFT  8
#define NK_BUILD_PORT_GMII_MASK   0x0000FF00u
#define NK_BUILD_CELLS_LOG2_SHIFT 16
#define NK_BUILD_CELLS_LOG2_MASK  0x00FF0000u

/* CTRL, STATUS, LINK_STATUS, STATS_CLEAR */
#define NK_CTRL_FREE_RUN          (1u << 0)
#define NK_STATUS_INIT_DONE       (1u << 0)
#define NK_LINK_STATUS_MASK       0x000001FFu
#define NK_STATS_CLEAR_ALL        (1u << 0)

/* FAULT_STATUS and FAULT_INFO */
#define NK_FAULT_LOG_DEPTH        16
#define NK_FAULT_STATUS_COUNT_MASK 0x0000001Fu
#define NK_FAULT_STATUS_OVERFLOW  (1u << 16)
#define NK_FAULT_INFO_CODE_SHIFT  0
#define NK_FAULT_INFO_CODE_MASK   0x000000FFu
#define NK_FAULT_INFO_PORT_SHIFT  8
#define NK_FAULT_INFO_PORT_MASK   0x00000F00u
#define NK_FAULT_INFO_VL_SHIFT    16
#define NK_FAULT_INFO_VL_MASK     0x0FFF0000u

/* ============================================================================
 * Interrupt causes
 * ============================================================================ */

#define NK_IRQ_FAULT              0
#define NK_IRQ_FAULT_OVF          1
#define NK_IRQ_LINK               2
#define NK_IRQ_ECC_DOUBLE         3
#define NK_IRQ_SYNC               4
#define NK_IRQ_HOST               5
#define NK_IRQ_SCHED              6
#define NK_NUM_IRQ                7

/* ============================================================================
 * Quotas and occupancy
 * ============================================================================ */

#define NK_REG_QUOTA_TT           0x000100u
#define NK_REG_QUOTA_RC           0x000104u
#define NK_REG_QUOTA_BE           0x000108u
#define NK_REG_QUOTA_STATUS       0x00010Cu
#define NK_REG_FREE_CELLS         0x000110u
#define NK_REG_USED_TT            0x000114u
#define NK_REG_USED_RC            0x000118u
#define NK_REG_USED_BE            0x00011Cu

#define NK_CELLS_MASK             0x00007FFFu
#define NK_QUOTA_STATUS_REFUSED   (1u << 0)

/* ============================================================================
 * Unit register blocks
 * ============================================================================ */

#define NK_BLK_TIME               0x000200u
#define NK_BLK_SYNC               0x000300u
#define NK_BLK_LOOKUP             0x000400u
#define NK_BLK_HOST               0x000500u
#define NK_BLK_SCHED              0x000800u
#define NK_BLK_REGS_SIZE          0x100u
#define NK_BLK_SCHED_SIZE         0x800u

/* Time */
#define NK_REG_TIME_NS_LO         0x000200u
#define NK_REG_TIME_NS_HI         0x000204u
#define NK_REG_TIME_FRAC          0x000208u
#define NK_REG_MONO_NS_LO         0x00020Cu
#define NK_REG_MONO_NS_HI         0x000210u
#define NK_REG_RATE               0x000214u
#define NK_REG_SLEW_LIMIT         0x000218u
#define NK_REG_ADJUST             0x00021Cu
#define NK_REG_ADJUST_REMAIN      0x000220u
#define NK_REG_STEP_LO            0x000224u
#define NK_REG_STEP_HI            0x000228u
#define NK_REG_TIME_STATUS        0x00022Cu
#define NK_REG_STEP_COUNT         0x000230u

#define NK_RATE_LIMIT             0x00369D03u
#define NK_SLEW_LIMIT_MASK        0x00FFFFFFu
#define NK_SLEW_LIMIT_MAX         0x001AAAAAu
#define NK_TIME_STATUS_STEP_PENDING (1u << 0)
#define NK_TIME_STATUS_SLEWING    (1u << 1)

/* Lookup */
#define NK_REG_BE_CMD             0x000400u
#define NK_REG_BE_MAC_LO          0x000404u
#define NK_REG_BE_MAC_HI          0x000408u
#define NK_REG_BE_PORT            0x00040Cu
#define NK_REG_BE_STATUS          0x000410u
#define NK_REG_LEARN_FAIL         0x000414u
#define NK_REG_LEARN_CTRL         0x000418u
#define NK_REG_LEARN_LOST         0x00041Cu

#define NK_BE_CMD_INSERT          1u
#define NK_BE_CMD_DELETE          2u
#define NK_BE_MAC_HI_MAC_MASK     0x0000FFFFu
#define NK_BE_MAC_HI_VID_SHIFT    16
#define NK_BE_MAC_HI_VID_MASK     0x0FFF0000u
#define NK_BE_PORT_MASK           0x0000000Fu
#define NK_BE_STATUS_BUSY         (1u << 0)
#define NK_BE_STATUS_FAILED       (1u << 1)
#define NK_LEARN_CTRL_ENABLE      (1u << 0)
#define NK_LEARN_CTRL_AGING_SHIFT 8
#define NK_LEARN_CTRL_AGING_MASK  0xFFFFFF00u

/* ============================================================================
 * Per-port blocks
 * ============================================================================ */

#define NK_BLK_PORT               0x001000u
#define NK_PORT_STRIDE            0x100u
#define NK_PORT_STATS_OFFSET      0x80u
#define NK_PORT_REG(port, offset) (NK_BLK_PORT + (port) * NK_PORT_STRIDE + (offset))

#define NK_PREG_CTRL              0x00u
#define NK_PREG_PCP_MAP           0x04u
#define NK_PREG_VLAN              0x08u
#define NK_PREG_BACKLOG_TT        0x0Cu
#define NK_PREG_BACKLOG_RC        0x10u
#define NK_PREG_BACKLOG_BE        0x14u
#define NK_PREG_BE_STRICT         0x18u
#define NK_PREG_CABLE_DELAY       0x1Cu
#define NK_PREG_BE_QUANTUM0       0x20u
#define NK_PREG_BE_QUANTUM(queue) (NK_PREG_BE_QUANTUM0 + 4u * (queue))
#define NK_PREG_COUNTER(counter)  (NK_PORT_STATS_OFFSET + 4u * (counter))
#define NK_PREG_RX_BYTES_LO       0xE0u
#define NK_PREG_RX_BYTES_HI       0xE4u
#define NK_PREG_TX_BYTES_LO       0xE8u
#define NK_PREG_TX_BYTES_HI       0xECu

#define NK_PORT_CTRL_ENABLE       (1u << 0)
#define NK_PCP_MAP_SHIFT(pcp)     (3u * (pcp))
#define NK_PCP_MAP_FIELD_MASK     0x7u
#define NK_VLAN_PVID_SHIFT        0
#define NK_VLAN_PVID_MASK         0x00000FFFu
#define NK_VLAN_PCP_SHIFT         12
#define NK_VLAN_PCP_MASK          0x00007000u
#define NK_BE_STRICT_MASK         0x000000FFu
#define NK_CABLE_DELAY_MASK       0x0000FFFFu
#define NK_BE_QUANTUM_MASK        0x0000FFFFu

/* ============================================================================
 * Per-port counters
 * ============================================================================ */

#define NK_CNT_RX_FRAMES          0
#define NK_CNT_RX_FCS_ERR         1
#define NK_CNT_RX_LEN_ERR         2
#define NK_CNT_RX_CODE_ERR        3
#define NK_CNT_RX_OVERFLOW        4
#define NK_CNT_DROP_VL            5
#define NK_CNT_DROP_VLAN          6
#define NK_CNT_DROP_WINDOW        7
#define NK_CNT_DROP_POLICE        8
#define NK_CNT_DROP_QUOTA         9
#define NK_CNT_DROP_NO_DEST       10
#define NK_CNT_DROP_BACKLOG       11
#define NK_CNT_DROP_LINK          12
#define NK_CNT_DROP_TT_STOP       13
#define NK_CNT_DROP_TT_LIMIT      14
#define NK_CNT_DROP_TT_LATE       15
#define NK_CNT_DROP_GUARD         16
#define NK_CNT_DROP_DRAIN         17
#define NK_CNT_TX_FRAMES          18
#define NK_CNT_TX_ECC_ABORT       19
#define NK_CNT_DROP_HOST_RING     20
#define NK_CNT_DROP_NOT_READY     21
#define NK_CNT_LOCAL_FAULT        22
#define NK_CNT_REMOTE_FAULT       23
#define NK_NUM_CNT                24

/* ============================================================================
 * Fault codes
 * ============================================================================ */

#define NK_FAULT_NONE             0x00
#define NK_FAULT_VL_UNKNOWN       0x01
#define NK_FAULT_VL_PORT          0x02
#define NK_FAULT_VL_DA            0x03
#define NK_FAULT_TT_WINDOW        0x04
#define NK_FAULT_QUOTA_TT         0x05
#define NK_FAULT_QUOTA_RC         0x06
#define NK_FAULT_ECC_DOUBLE       0x07
#define NK_FAULT_TT_LONG          0x08
#define NK_FAULT_TT_STALE         0x09
#define NK_FAULT_TT_LIMIT         0x0A
#define NK_FAULT_SCHED_ORDER      0x0B
#define NK_FAULT_SYNC_PAYLOAD     0x0C
#define NK_FAULT_AXI_ERROR        0x0D
#define NK_FAULT_QUOTA_CONFIG     0x0E
#define NK_FAULT_SYNC_WINDOW      0x0F
#define NK_FAULT_HOST_LEN         0x10
#define NK_FAULT_CSR_TIMEOUT      0x11

/* ============================================================================
 * Table windows
 * ============================================================================ */

#define NK_TBL_VL                 0x100000u
#define NK_TBL_VL_STRIDE          32u
#define NK_TBL_VLAN               0x120000u
#define NK_TBL_VLAN_STRIDE        4u
#define NK_TBL_BE                 0x130000u
#define NK_TBL_BE_STRIDE          16u
#define NK_TBL_POLICE             0x150000u
#define NK_TBL_POLICE_STRIDE      8u
#define NK_TBL_VL_STATS           0x160000u
#define NK_TBL_VL_STATS_STRIDE    16u
#define NK_TBL_SCHED              0x200000u

#define NK_VL_WORD(vl, word)      (NK_TBL_VL + (vl) * NK_TBL_VL_STRIDE + 4u * (word))
#define NK_VLAN_ENTRY(vid)        (NK_TBL_VLAN + (vid) * NK_TBL_VLAN_STRIDE)
#define NK_BE_WORD(set, way, word) \
  (NK_TBL_BE + ((set) * 4u + (way)) * NK_TBL_BE_STRIDE + 4u * (word))
#define NK_POLICE_WORD(vl, word)  (NK_TBL_POLICE + (vl) * NK_TBL_POLICE_STRIDE + 4u * (word))
#define NK_VL_STATS_WORD(vl, word) \
  (NK_TBL_VL_STATS + (vl) * NK_TBL_VL_STATS_STRIDE + 4u * (word))

/* VL table word 0, masks in place; word 7 commits the staged entry */
#define NK_VL_W0_VALID_SHIFT       0
#define NK_VL_W0_VALID_MASK        0x00000001u
#define NK_VL_W0_CLASS_SHIFT       1
#define NK_VL_W0_CLASS_MASK        0x00000006u
#define NK_VL_W0_IN_PORT_SHIFT     3
#define NK_VL_W0_IN_PORT_MASK      0x00000078u
#define NK_VL_W0_MASK_SHIFT        7
#define NK_VL_W0_MASK_MASK         0x0000FF80u
#define NK_VL_W0_RC_QUEUE_SHIFT    16
#define NK_VL_W0_RC_QUEUE_MASK     0x00070000u
#define NK_VL_W0_TT_LIMIT_SHIFT    19
#define NK_VL_W0_TT_LIMIT_MASK     0x00780000u
#define NK_VL_W0_WIN_ENABLE_SHIFT  23
#define NK_VL_W0_WIN_ENABLE_MASK   0x00800000u
#define NK_VL_W0_SYNC_MASTER_SHIFT 24
#define NK_VL_W0_SYNC_MASTER_MASK  0x07000000u
#define NK_VL_W0_SYNC_TYPES_SHIFT  27
#define NK_VL_W0_SYNC_TYPES_MASK   0x78000000u

#define NK_VL_WORD_WIN_OFFSET0     1
#define NK_VL_WORD_WIN_WIDTH0      2
#define NK_VL_WORD_WIN_OFFSET1     3
#define NK_VL_WORD_WIN_WIDTH1      4
#define NK_VL_WORD_RC_GAP          5
#define NK_VL_WORD_RC_JITTER       6
#define NK_VL_WORD_COMMIT          7

#define NK_CLASS_BE                0
#define NK_CLASS_RC                1
#define NK_CLASS_TT                2
#define NK_CLASS_SYNC              3

/* VLAN table */
#define NK_VLAN_MEMBERS_MASK       0x000001FFu

/* Per-VL statistics words */
#define NK_VL_STATS_ACCEPTED       0
#define NK_VL_STATS_WINDOW_DROPS   1
#define NK_VL_STATS_POLICE_DROPS   2

/* BE table window, read only */
#define NK_BE_W1_MAC_MASK          0x0000FFFFu
#define NK_BE_W1_VID_SHIFT         16
#define NK_BE_W1_VID_MASK          0x0FFF0000u
#define NK_BE_W2_PORT_MASK         0x0000000Fu
#define NK_BE_W2_VALID             (1u << 8)
#define NK_BE_W2_STATIC            (1u << 9)
#define NK_BE_W2_AGE_SHIFT         10
#define NK_BE_W2_AGE_MASK          0x00000C00u

#endif
