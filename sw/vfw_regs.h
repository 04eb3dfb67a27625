/* ============================================================================
 * vfw_regs.h : register offsets and fields of the control port
 * ============================================================================
 */

#ifndef VFW_REGS_H
#define VFW_REGS_H

/* ============================================================================
 * Register offsets
 * ============================================================================
 */

#define VFW_REG_ID               0x0000u
#define VFW_REG_CONFIG_RULES     0x0004u
#define VFW_REG_CONFIG_SLOTS     0x0008u
#define VFW_REG_CTRL             0x0010u
#define VFW_REG_STATUS           0x0014u
#define VFW_REG_IRQ_STATUS       0x0018u
#define VFW_REG_IRQ_ENABLE       0x001Cu
#define VFW_REG_BUF_RESERVE0     0x0020u
#define VFW_REG_BUF_RESERVE1     0x0024u
#define VFW_REG_BUF_FREE         0x0028u
#define VFW_REG_TICK_DIVIDER     0x0030u
#define VFW_REG_ZONE_CFG_BASE    0x0100u
#define VFW_REG_VLAN_MAP0_BASE   0x0200u
#define VFW_REG_VLAN_MAP1_BASE   0x0240u
#define VFW_REG_ZONE_DEFAULTS    0x0280u
#define VFW_REG_COUNTER_BASE     0x1000u
#define VFW_REG_COUNTER_PORT     0x0200u

#define VFW_ZONES                16u
#define VFW_VLAN_MAP_ENTRIES     16u
#define VFW_PORTS                2u

#define VFW_REG_ZONE_CFG(z)      (VFW_REG_ZONE_CFG_BASE + 4u * (unsigned)(z))
#define VFW_REG_VLAN_MAP0(i)     (VFW_REG_VLAN_MAP0_BASE + 4u * (unsigned)(i))
#define VFW_REG_VLAN_MAP1(i)     (VFW_REG_VLAN_MAP1_BASE + 4u * (unsigned)(i))

/* Low word first: its read latches the high word for the next read of +4 */
#define VFW_REG_COUNTER_LO(p, k) \
  (VFW_REG_COUNTER_BASE + VFW_REG_COUNTER_PORT * (unsigned)(p) + 8u * (unsigned)(k))
#define VFW_REG_COUNTER_HI(p, k) (VFW_REG_COUNTER_LO(p, k) + 4u)

/* ============================================================================
 * Fixed values
 * ============================================================================
 */

#define VFW_ID_VALUE             0x56465701u
#define VFW_TICK_DIVIDER_RESET   57500u

/* ============================================================================
 * CTRL
 * ============================================================================
 */

#define VFW_CTRL_FAIL_OPEN_SHIFT   0u
#define VFW_CTRL_FAIL_OPEN_MASK    0x00000001u
#define VFW_CTRL_REVALIDATE_SHIFT  1u
#define VFW_CTRL_REVALIDATE_MASK   0x00000002u
#define VFW_CTRL_OVERFLOW_SHIFT    2u
#define VFW_CTRL_OVERFLOW_MASK     0x0000000Cu
#define VFW_CTRL_FLUSH_SHIFT       8u
#define VFW_CTRL_FLUSH_MASK        0x00000100u

/* ============================================================================
 * STATUS, IRQ_STATUS and IRQ_ENABLE
 * ============================================================================
 */

#define VFW_STATUS_TABLE_READY_SHIFT  0u
#define VFW_STATUS_TABLE_READY_MASK   0x00000001u

#define VFW_IRQ_HOST_CUT_SHIFT        0u
#define VFW_IRQ_HOST_CUT_MASK         0x00000001u
#define VFW_IRQ_EVENT_DROP_SHIFT      1u
#define VFW_IRQ_EVENT_DROP_MASK       0x00000002u
#define VFW_IRQ_COUNTER_HALF_SHIFT    2u
#define VFW_IRQ_COUNTER_HALF_MASK     0x00000004u
#define VFW_IRQ_ALL_MASK              0x00000007u

/* ============================================================================
 * Buffer and tick registers
 * ============================================================================
 */

#define VFW_BUF_PAGES_SHIFT        0u
#define VFW_BUF_PAGES_MASK         0x000003FFu
#define VFW_TICK_DIVIDER_SHIFT     0u
#define VFW_TICK_DIVIDER_MASK      0x0000FFFFu

/* ============================================================================
 * ZONE_CFG
 * ============================================================================
 */

#define VFW_ZONE_CFG_MODE_SHIFT      0u
#define VFW_ZONE_CFG_MODE_MASK       0x00000003u
#define VFW_ZONE_CFG_NON_IP_SHIFT    2u
#define VFW_ZONE_CFG_NON_IP_MASK     0x0000000Cu
#define VFW_ZONE_CFG_NO_MATCH_SHIFT  4u
#define VFW_ZONE_CFG_NO_MATCH_MASK   0x00000030u
#define VFW_ZONE_CFG_MIRROR_SHIFT    6u
#define VFW_ZONE_CFG_MIRROR_MASK     0x00000040u

/* ============================================================================
 * VLAN_MAP0, VLAN_MAP1 and ZONE_DEFAULTS
 * ============================================================================
 */

#define VFW_VLAN_MAP_VID_SHIFT     0u
#define VFW_VLAN_MAP_VID_MASK      0x00000FFFu
#define VFW_VLAN_MAP_ZONE_SHIFT    16u
#define VFW_VLAN_MAP_ZONE_MASK     0x000F0000u
#define VFW_VLAN_MAP_VALID_SHIFT   31u
#define VFW_VLAN_MAP_VALID_MASK    0x80000000u

#define VFW_ZONE_DEFAULTS_UNTAGGED_SHIFT(p)  (8u * (unsigned)(p))
#define VFW_ZONE_DEFAULTS_DEFAULT_SHIFT(p)   (8u * (unsigned)(p) + 4u)
#define VFW_ZONE_DEFAULTS_ZONE_MASK          0x0000000Fu

/* ============================================================================
 * Field values
 * ============================================================================
 */

enum vfw_zone_mode {
  VFW_ZONE_BYPASS    = 0,
  VFW_ZONE_STATELESS = 1,
  VFW_ZONE_STATEFUL  = 2
};

enum vfw_action {
  VFW_ACT_FORWARD = 0,
  VFW_ACT_DROP    = 1,
  VFW_ACT_PUNT    = 2
};

enum vfw_overflow {
  VFW_OVERFLOW_REFUSE = 0,
  VFW_OVERFLOW_EVICT  = 1,
  VFW_OVERFLOW_RANDOM = 2
};

/* Drop reasons, also the counter index in a port's block */
enum vfw_drop_reason {
  VFW_DROP_NONE            = 0,
  VFW_DROP_WINDOW_FULL     = 1,
  VFW_DROP_NO_BUFFER       = 2,
  VFW_DROP_RX_ERROR        = 3,
  VFW_DROP_MALFORMED       = 4,
  VFW_DROP_TOO_DEEP        = 5,
  VFW_DROP_NON_IP          = 6,
  VFW_DROP_ACL_DENY        = 7,
  VFW_DROP_TCP_NO_CONN     = 8,
  VFW_DROP_TCP_INVALID     = 9,
  VFW_DROP_TABLE_FULL      = 10,
  VFW_DROP_CLASSIFIER_BUSY = 11,
  VFW_DROP_NOT_READY       = 12,
  VFW_DROP_ADMISSION       = 13,
  VFW_DROP_REVALIDATED     = 14,
  VFW_DROP_ZONE_DEFAULT    = 15
};

enum vfw_counter {
  VFW_CNT_RX_FRAMES   = 16,
  VFW_CNT_RX_BYTES    = 17,
  VFW_CNT_TX_FRAMES   = 18,
  VFW_CNT_TX_BYTES    = 19,
  VFW_CNT_HOST_FRAMES = 20,
  VFW_CNT_HOST_CUT    = 21,
  VFW_CNT_MAPPED      = 22
};

#endif /* VFW_REGS_H */
