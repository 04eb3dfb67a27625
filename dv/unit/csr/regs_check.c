/* ============================================================================
 * regs_check.c : register header against the register chapter
 * ============================================================================
 */

#include "vfw_regs.h"

/* Offsets */
_Static_assert(VFW_REG_CTRL == 0x10u, "CTRL offset");
_Static_assert(VFW_REG_TICK_DIVIDER == 0x30u, "TICK_DIVIDER offset");
_Static_assert(VFW_REG_ZONE_CFG(15) == 0x13Cu, "last ZONE_CFG");
_Static_assert(VFW_REG_VLAN_MAP0(15) == 0x23Cu, "last VLAN_MAP0");
_Static_assert(VFW_REG_VLAN_MAP1(0) == 0x240u, "first VLAN_MAP1");
_Static_assert(VFW_REG_COUNTER_LO(0, VFW_DROP_WINDOW_FULL) == 0x1008u, "port 0 window full");
_Static_assert(VFW_REG_COUNTER_HI(1, VFW_CNT_HOST_CUT) == 0x12ACu, "port 1 host cut high");

_Static_assert(VFW_REG_OCCUPANCY == 0x34u, "OCCUPANCY offset");
_Static_assert(VFW_REG_HASH_KEY(3) == 0x30Cu, "last HASH_KEY");
_Static_assert(VFW_REG_TIMEOUT(VFW_TIMEOUT_STATELESS) == 0x35Cu, "TIMEOUT_STATELESS");
_Static_assert(VFW_REG_MISS_CAP == 0x368u, "MISS_CAP offset");
_Static_assert(VFW_REG_TOKEN_RATE(15) == 0x3BCu, "last TOKEN_RATE");
_Static_assert(VFW_REG_TOKEN_BURST(0) == 0x3C0u, "first TOKEN_BURST");
_Static_assert(VFW_REG_TOKEN_BURST(15) < VFW_REG_LOADER_FIRST, "token buckets below the loader");
_Static_assert(VFW_REG_EVENT_DROPS == 0x504u, "EVENT_DROPS offset");
_Static_assert(VFW_REG_RULE_SRC_MASK(3) == 0x42Cu, "last RULE_SRC_MASK");
_Static_assert(VFW_REG_RULE_DST(0) == 0x430u, "first RULE_DST");
_Static_assert(VFW_REG_LOAD_ROWS == 0x464u, "LOAD_ROWS offset");
_Static_assert(VFW_REG_LOAD_ROWS <= VFW_REG_LOADER_LAST, "loader registers in their window");

/* Fields */
_Static_assert(VFW_CTRL_OVERFLOW_MASK == (3u << VFW_CTRL_OVERFLOW_SHIFT), "overflow field");
_Static_assert(VFW_ZONE_CFG_NO_MATCH_MASK == (3u << VFW_ZONE_CFG_NO_MATCH_SHIFT), "no-match field");
_Static_assert(VFW_VLAN_MAP_ZONE_MASK == (0xFu << VFW_VLAN_MAP_ZONE_SHIFT), "VLAN zone field");
_Static_assert(VFW_ZONE_DEFAULTS_DEFAULT_SHIFT(1) == 12u, "port 1 default zone");
_Static_assert(VFW_LOAD_STATUS_RESULT_MASK == (0xFu << VFW_LOAD_STATUS_RESULT_SHIFT),
               "load result field");
_Static_assert(VFW_RULE_MISC_FLAGS_MASK == (0xFu << VFW_RULE_MISC_FLAGS_SHIFT), "rule flags");
_Static_assert(VFW_RULE_MISC_IPV6 == (1u << VFW_RULE_MISC_FLAGS_SHIFT), "IPv6 flag");
_Static_assert(VFW_LOAD_ROWS_DPORT_MASK == (0x1FFu << VFW_LOAD_ROWS_DPORT_SHIFT), "rows field");
_Static_assert(VFW_LOAD_ERR_NOT_MEMBER == 9, "last load result");
_Static_assert(VFW_IRQ_ALL_MASK == (VFW_IRQ_HOST_CUT_MASK | VFW_IRQ_EVENT_DROP_MASK |
                                    VFW_IRQ_COUNTER_HALF_MASK), "interrupt bits");

int vfw_regs_check(void);

int vfw_regs_check(void) {
  return (int)(VFW_ID_VALUE & 0u);
}
