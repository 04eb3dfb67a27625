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
#define VFW_REG_OCCUPANCY        0x0034u
#define VFW_REG_ZONE_CFG_BASE    0x0100u
#define VFW_REG_VLAN_MAP0_BASE   0x0200u
#define VFW_REG_VLAN_MAP1_BASE   0x0240u
#define VFW_REG_ZONE_DEFAULTS    0x0280u
#define VFW_REG_HASH_KEY_BASE    0x0300u
#define VFW_REG_TIMEOUT_BASE     0x0340u
#define VFW_REG_EVICT_IDLE       0x0360u
#define VFW_REG_RANDOM_THRESHOLD 0x0364u
#define VFW_REG_MISS_CAP         0x0368u
#define VFW_REG_TOKEN_RATE_BASE  0x0380u
#define VFW_REG_TOKEN_BURST_BASE 0x03C0u
#define VFW_REG_EVENT_MASK       0x0500u
#define VFW_REG_EVENT_DROPS      0x0504u
#define VFW_REG_COUNTER_BASE     0x1000u
#define VFW_REG_COUNTER_PORT     0x0200u

/* Register windows of other units */
#define VFW_REG_LOADER_FIRST     0x0400u
#define VFW_REG_LOADER_LAST      0x04FFu
#define VFW_REG_RULE_CNT_FIRST   0x3FF0u
#define VFW_REG_RULE_CNT_LAST    0x7FFFu

#define VFW_HASH_KEYS            4u
#define VFW_TIMEOUTS             8u

#define VFW_ZONES                16u
#define VFW_VLAN_MAP_ENTRIES     16u
#define VFW_PORTS                2u

#define VFW_REG_ZONE_CFG(z)      (VFW_REG_ZONE_CFG_BASE + 4u * (unsigned)(z))
#define VFW_REG_VLAN_MAP0(i)     (VFW_REG_VLAN_MAP0_BASE + 4u * (unsigned)(i))
#define VFW_REG_VLAN_MAP1(i)     (VFW_REG_VLAN_MAP1_BASE + 4u * (unsigned)(i))
#define VFW_REG_HASH_KEY(k)      (VFW_REG_HASH_KEY_BASE + 4u * (unsigned)(k))
#define VFW_REG_TIMEOUT(s)       (VFW_REG_TIMEOUT_BASE + 4u * (unsigned)(s))
#define VFW_REG_TOKEN_RATE(z)    (VFW_REG_TOKEN_RATE_BASE + 4u * (unsigned)(z))
#define VFW_REG_TOKEN_BURST(z)   (VFW_REG_TOKEN_BURST_BASE + 4u * (unsigned)(z))

/* Low word first: its read latches the high word for the next read of +4 */
#define VFW_REG_COUNTER_LO(p, k) \
  (VFW_REG_COUNTER_BASE + VFW_REG_COUNTER_PORT * (unsigned)(p) + 8u * (unsigned)(k))
#define VFW_REG_COUNTER_HI(p, k) (VFW_REG_COUNTER_LO(p, k) + 4u)

/* Rule counters, read low word first inside their own window */
#define VFW_REG_RETIRED_PACKETS_LO  0x3FF0u
#define VFW_REG_RETIRED_PACKETS_HI  0x3FF4u
#define VFW_REG_RETIRED_BYTES_LO    0x3FF8u
#define VFW_REG_RETIRED_BYTES_HI    0x3FFCu
#define VFW_REG_RULE_COUNTER_BASE   0x4000u
#define VFW_REG_RULE_COUNTER_STRIDE 0x10u
#define VFW_REG_RULE_PACKETS_LO(r) \
  (VFW_REG_RULE_COUNTER_BASE + VFW_REG_RULE_COUNTER_STRIDE * (unsigned)(r))
#define VFW_REG_RULE_PACKETS_HI(r)  (VFW_REG_RULE_PACKETS_LO(r) + 4u)
#define VFW_REG_RULE_BYTES_LO(r)    (VFW_REG_RULE_PACKETS_LO(r) + 8u)
#define VFW_REG_RULE_BYTES_HI(r)    (VFW_REG_RULE_PACKETS_LO(r) + 12u)

/* ============================================================================
 * Fixed values
 * ============================================================================
 */

#define VFW_ID_VALUE             0x56465701u
#define VFW_TICK_DIVIDER_RESET   57500u
#define VFW_HASH_KEY0_RESET      0x9E3779B9u
#define VFW_HASH_KEY1_RESET      0x7F4A7C15u
#define VFW_HASH_KEY2_RESET      0x85EBCA6Bu
#define VFW_HASH_KEY3_RESET      0xC2B2AE35u
#define VFW_EVICT_IDLE_RESET     10u
#define VFW_TOKEN_RATE_RESET     0xFFFFu
#define VFW_TOKEN_BURST_RESET    0xFFFFu
#define VFW_EVENT_MASK_RESET     0xEu
#define VFW_STATUS_RESET         0x2u
#define VFW_ZONE_CFG_RESET       0x10u
#define VFW_BUF_RESERVE_RESET    64u
#define VFW_MISS_CAP_RESET       24u

/* Three quarters of CONFIG_SLOTS */
#define VFW_RANDOM_THRESHOLD_RESET(slots) ((unsigned)(slots) / 4u * 3u)

/* Idle timeouts after reset, in ticks */
#define VFW_TIMEOUT_SYN_RESET       5u
#define VFW_TIMEOUT_EST_RESET       3600u
#define VFW_TIMEOUT_FIN_RESET       60u
#define VFW_TIMEOUT_CLOSE_RESET     10u
#define VFW_TIMEOUT_UDP_NEW_RESET   30u
#define VFW_TIMEOUT_UDP_EST_RESET   180u
#define VFW_TIMEOUT_ICMP_RESET      30u
#define VFW_TIMEOUT_STATELESS_RESET 300u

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
#define VFW_STATUS_TABLE_EMPTY_SHIFT  1u
#define VFW_STATUS_TABLE_EMPTY_MASK   0x00000002u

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
 * Lookup path and event registers
 * ============================================================================
 */

#define VFW_OCCUPANCY_MASK         0x0000FFFFu
#define VFW_TIMEOUT_MASK           0x0000FFFFu
#define VFW_EVICT_IDLE_MASK        0x0000FFFFu
#define VFW_RANDOM_THRESHOLD_MASK  0x0000FFFFu
#define VFW_MISS_CAP_MASK          0x0000003Fu
#define VFW_TOKEN_RATE_MASK        0x0000FFFFu
#define VFW_TOKEN_BURST_MASK       0x0000FFFFu
#define VFW_EVENT_MASK_MASK        0x0000000Fu
#define VFW_EVENT_MASK_CREATE      0x00000002u
#define VFW_EVENT_MASK_DELETE      0x00000004u
#define VFW_EVENT_MASK_DENY        0x00000008u
#define VFW_EVENT_DROPS_MASK       0xFFFFFFFFu

/* Idle timeouts, in register order */
enum vfw_timeout {
  VFW_TIMEOUT_SYN       = 0,
  VFW_TIMEOUT_EST       = 1,
  VFW_TIMEOUT_FIN       = 2,
  VFW_TIMEOUT_CLOSE     = 3,
  VFW_TIMEOUT_UDP_NEW   = 4,
  VFW_TIMEOUT_UDP_EST   = 5,
  VFW_TIMEOUT_ICMP      = 6,
  VFW_TIMEOUT_STATELESS = 7
};

/* ============================================================================
 * Rule loader
 * ============================================================================
 */

#define VFW_REG_LOAD_CMD            0x0400u
#define VFW_REG_LOAD_STATUS         0x0404u
#define VFW_REG_RULE_SLOT           0x0408u
#define VFW_REG_RULE_ACTION         0x040Cu
#define VFW_REG_RULE_SRC_BASE       0x0410u
#define VFW_REG_RULE_SRC_MASK_BASE  0x0420u
#define VFW_REG_RULE_DST_BASE       0x0430u
#define VFW_REG_RULE_DST_MASK_BASE  0x0440u
#define VFW_REG_RULE_MISC           0x0450u
#define VFW_REG_RULE_MISC_MASK      0x0454u
#define VFW_REG_RULE_SPORT          0x0458u
#define VFW_REG_RULE_DPORT          0x045Cu
#define VFW_REG_LOAD_FREE           0x0460u
#define VFW_REG_LOAD_ROWS           0x0464u

/* Word w holds address bits 32w+31 to 32w */
#define VFW_REG_RULE_SRC(w)       (VFW_REG_RULE_SRC_BASE + 4u * (unsigned)(w))
#define VFW_REG_RULE_SRC_MASK(w)  (VFW_REG_RULE_SRC_MASK_BASE + 4u * (unsigned)(w))
#define VFW_REG_RULE_DST(w)       (VFW_REG_RULE_DST_BASE + 4u * (unsigned)(w))
#define VFW_REG_RULE_DST_MASK(w)  (VFW_REG_RULE_DST_MASK_BASE + 4u * (unsigned)(w))

#define VFW_LOAD_CMD_MASK             0x0000000Fu
#define VFW_LOAD_STATUS_BUSY_MASK     0x00000001u
#define VFW_LOAD_STATUS_OPEN_MASK     0x00000002u
#define VFW_LOAD_STATUS_FRESH_MASK    0x00000004u
#define VFW_LOAD_STATUS_DRAINING_MASK 0x00000008u
#define VFW_LOAD_STATUS_GEN_MASK      0x00000010u
#define VFW_LOAD_STATUS_RESULT_SHIFT  8u
#define VFW_LOAD_STATUS_RESULT_MASK   0x00000F00u
#define VFW_LOAD_STATUS_COMMITS_SHIFT 16u
#define VFW_LOAD_STATUS_COMMITS_MASK  0xFFFF0000u

#define VFW_RULE_SLOT_MASK            0x000003FFu
#define VFW_RULE_ACTION_SHIFT         0u
#define VFW_RULE_ACTION_MASK          0x00000003u
#define VFW_RULE_MIRROR_SHIFT         2u
#define VFW_RULE_MIRROR_MASK          0x00000004u

#define VFW_RULE_MISC_ZONE_SHIFT      0u
#define VFW_RULE_MISC_ZONE_MASK       0x0000000Fu
#define VFW_RULE_MISC_PROTOCOL_SHIFT  8u
#define VFW_RULE_MISC_PROTOCOL_MASK   0x0000FF00u
#define VFW_RULE_MISC_FLAGS_SHIFT     16u
#define VFW_RULE_MISC_FLAGS_MASK      0x000F0000u
#define VFW_RULE_MISC_IPV6            0x00010000u
#define VFW_RULE_MISC_FIRST_FRAG      0x00020000u
#define VFW_RULE_MISC_NONFIRST_FRAG   0x00040000u

#define VFW_RULE_PORT_LOW_SHIFT       0u
#define VFW_RULE_PORT_LOW_MASK        0x0000FFFFu
#define VFW_RULE_PORT_HIGH_SHIFT      16u
#define VFW_RULE_PORT_HIGH_MASK       0xFFFF0000u

#define VFW_LOAD_FREE_MASK            0x000007FFu
#define VFW_LOAD_ROWS_SPORT_SHIFT     0u
#define VFW_LOAD_ROWS_SPORT_MASK      0x000001FFu
#define VFW_LOAD_ROWS_DPORT_SHIFT     16u
#define VFW_LOAD_ROWS_DPORT_MASK      0x01FF0000u

enum vfw_load_cmd {
  VFW_LOAD_BEGIN_FRESH = 1,
  VFW_LOAD_BEGIN_EDIT  = 2,
  VFW_LOAD_ADD         = 3,
  VFW_LOAD_REMOVE      = 4,
  VFW_LOAD_COMMIT      = 5,
  VFW_LOAD_ABORT       = 6
};

enum vfw_load_result {
  VFW_LOAD_OK              = 0,
  VFW_LOAD_ERR_BUSY        = 1,
  VFW_LOAD_ERR_NO_BUILD    = 2,
  VFW_LOAD_ERR_SLOT        = 3,
  VFW_LOAD_ERR_NO_ROW      = 4,
  VFW_LOAD_ERR_DRAINING    = 5,
  VFW_LOAD_ERR_RANGE       = 6,
  VFW_LOAD_ERR_OP          = 7,
  VFW_LOAD_ERR_NO_BOUNDARY = 8,
  VFW_LOAD_ERR_NOT_MEMBER  = 9
};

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

/* CONFIG_RULES and CONFIG_SLOTS of the full and the layout configuration */
#define VFW_CONFIG_RULES_FULL    1024u
#define VFW_CONFIG_SLOTS_FULL    16384u
#define VFW_CONFIG_RULES_LAYOUT  256u
#define VFW_CONFIG_SLOTS_LAYOUT  2048u

/* ============================================================================
 * Host stream metadata (tuser of the first beat of a copy)
 * ============================================================================
 */

#define VFW_HOST_ERROR_MASK        0x00000001u
#define VFW_HOST_PORT_SHIFT        1u
#define VFW_HOST_PORT_MASK         0x00000002u
#define VFW_HOST_MIRROR_SHIFT      2u
#define VFW_HOST_MIRROR_MASK       0x00000004u
#define VFW_HOST_ZONE_SHIFT        3u
#define VFW_HOST_ZONE_MASK         0x00000078u
#define VFW_HOST_SOURCE_SHIFT      7u
#define VFW_HOST_SOURCE_MASK       0x00000380u
#define VFW_HOST_RULE_SHIFT        10u
#define VFW_HOST_RULE_MASK         0x000FFC00u
#define VFW_HOST_RULE_VALID_SHIFT  20u
#define VFW_HOST_RULE_VALID_MASK   0x00100000u
#define VFW_HOST_GENERATION_SHIFT  21u
#define VFW_HOST_GENERATION_MASK   0x00200000u

/* Decision source in the host metadata */
enum vfw_host_source {
  VFW_SOURCE_BYPASS     = 0,
  VFW_SOURCE_NON_IP     = 1,
  VFW_SOURCE_FAIL_MODE  = 2,
  VFW_SOURCE_RULE       = 3,
  VFW_SOURCE_CONNECTION = 4,
  VFW_SOURCE_NO_MATCH   = 5
};

/* ============================================================================
 * Event records
 * ============================================================================
 */

/* Six 64-bit beats, tlast on the last. Beats 1 and 2 hold the lower address
 * (bits 127:64, then 63:0) and beats 3 and 4 the upper address. */
#define VFW_EVENT_BEATS                6u
#define VFW_EVENT_BEAT_HEADER          0u
#define VFW_EVENT_BEAT_LOWER_ADDR_HI   1u
#define VFW_EVENT_BEAT_LOWER_ADDR_LO   2u
#define VFW_EVENT_BEAT_UPPER_ADDR_HI   3u
#define VFW_EVENT_BEAT_UPPER_ADDR_LO   4u
#define VFW_EVENT_BEAT_PORTS           5u

/* Header beat */
#define VFW_EVENT_TYPE_SHIFT        0u
#define VFW_EVENT_TYPE_MASK         0x000000000000000Full
#define VFW_EVENT_DETAIL_SHIFT      4u
#define VFW_EVENT_DETAIL_MASK       0x00000000000000F0ull
#define VFW_EVENT_ZONE_SHIFT        8u
#define VFW_EVENT_ZONE_MASK         0x0000000000000F00ull
#define VFW_EVENT_PROTOCOL_SHIFT    12u
#define VFW_EVENT_PROTOCOL_MASK     0x00000000000FF000ull
#define VFW_EVENT_IPV6_SHIFT        20u
#define VFW_EVENT_IPV6_MASK         0x0000000000100000ull
#define VFW_EVENT_PORT_SHIFT        21u
#define VFW_EVENT_PORT_MASK         0x0000000000200000ull
#define VFW_EVENT_RULE_SHIFT        22u
#define VFW_EVENT_RULE_MASK         0x00000000FFC00000ull
#define VFW_EVENT_GENERATION_SHIFT  32u
#define VFW_EVENT_GENERATION_MASK   0x0000000100000000ull
#define VFW_EVENT_TIMESTAMP_SHIFT   48u
#define VFW_EVENT_TIMESTAMP_MASK    0xFFFF000000000000ull

/* Port beat */
#define VFW_EVENT_LOWER_PORT_SHIFT  48u
#define VFW_EVENT_LOWER_PORT_MASK   0xFFFF000000000000ull
#define VFW_EVENT_UPPER_PORT_SHIFT  32u
#define VFW_EVENT_UPPER_PORT_MASK   0x0000FFFF00000000ull

enum vfw_event_type {
  VFW_EVENT_CREATE = 1,
  VFW_EVENT_DELETE = 2,
  VFW_EVENT_DENY   = 3
};

/* Detail of a delete event */
enum vfw_delete_reason {
  VFW_DELETE_IDLE       = 0,
  VFW_DELETE_TCP_CLOSE  = 1,
  VFW_DELETE_EVICT      = 2,
  VFW_DELETE_REVALIDATE = 3,
  VFW_DELETE_FLUSH      = 4
};

#endif /* VFW_REGS_H */
