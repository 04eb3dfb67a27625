# ============================================================================
# units.mk : units laid out alone and their parameters
# ============================================================================

# Each unit is an instance of the engine (or of its lookup core, miss
# tracker and connection table) at the layout size, with the parameters that
# the instance gets there. Units of two instances are laid out once, as port
# 0. The list runs from the smallest unit to the largest, and ends with the
# logic between parts.
PNR_UNITS := \
  reset_sync \
  sweeper_acl \
  events \
  rx_gate \
  host_mux \
  conn_table_bank \
  counters \
  conn_table_evict \
  admission \
  csr \
  lookup_key \
  flow_ctrl \
  egress \
  lookup_read \
  sweeper \
  rule_counters \
  lookup_queues \
  pkt_buf \
  acl \
  policy_loader \
  lookup_state \
  conn_table_insert \
  parser \
  miss_tracker_offer \
  miss_tracker_lists \
  miss_tracker_match \
  miss_tracker \
  conn_table \
  lookup \
  top

# Connection table rows per bank at the layout size (512 buckets, 8 banks)
PNR_TABLE_ROWS := 64

PNR_LAYOUT_CFG := CFG=vfw_pkg::VfwCfgLayout

PNR_PARAMS_parser            := $(PNR_LAYOUT_CFG)
PNR_PARAMS_egress            := $(PNR_LAYOUT_CFG)
PNR_PARAMS_pkt_buf           := $(PNR_LAYOUT_CFG)
PNR_PARAMS_flow_ctrl         := $(PNR_LAYOUT_CFG)
PNR_PARAMS_policy_loader     := $(PNR_LAYOUT_CFG)
PNR_PARAMS_events            := $(PNR_LAYOUT_CFG)
PNR_PARAMS_rule_counters     := $(PNR_LAYOUT_CFG)
PNR_PARAMS_acl               := $(PNR_LAYOUT_CFG)
PNR_PARAMS_conn_table_bank   := ROWS=$(PNR_TABLE_ROWS)
PNR_PARAMS_conn_table_insert := ROWS=$(PNR_TABLE_ROWS)
PNR_PARAMS_sweeper           := $(PNR_LAYOUT_CFG)
PNR_PARAMS_counters          := $(PNR_LAYOUT_CFG)
PNR_PARAMS_csr               := $(PNR_LAYOUT_CFG)
PNR_PARAMS_lookup_key        := $(PNR_LAYOUT_CFG)
PNR_PARAMS_lookup_queues     := $(PNR_LAYOUT_CFG)
PNR_PARAMS_lookup_state      := $(PNR_LAYOUT_CFG)
PNR_PARAMS_admission         := $(PNR_LAYOUT_CFG)
PNR_PARAMS_miss_tracker       := $(PNR_LAYOUT_CFG)
PNR_PARAMS_conn_table         := $(PNR_LAYOUT_CFG)
PNR_PARAMS_lookup             := $(PNR_LAYOUT_CFG)
PNR_PARAMS_top                := $(PNR_LAYOUT_CFG)

# ============================================================================
# Logic between parts
# ============================================================================

# These units are laid out without their parts, which are units of their
# own. Nets between a part and the unit's logic become ports.
PNR_PARTS_miss_tracker := \
  vfw_miss_tracker_match \
  vfw_miss_tracker_lists \
  vfw_miss_tracker_offer

PNR_PARTS_conn_table := \
  vfw_conn_table_bank \
  vfw_conn_table_insert

PNR_PARTS_lookup := \
  vfw_lookup_key \
  vfw_miss_tracker \
  vfw_lookup_read \
  vfw_lookup_queues \
  vfw_sweeper_acl \
  vfw_admission \
  vfw_lookup_state

PNR_PARTS_top := \
  vfw_reset_sync \
  vfw_rx_gate \
  vfw_parser \
  vfw_egress \
  vfw_pkt_buf \
  vfw_flow_ctrl \
  vfw_policy_loader \
  vfw_events \
  vfw_rule_counters \
  vfw_lookup \
  vfw_acl \
  vfw_conn_table \
  vfw_conn_table_evict \
  vfw_sweeper \
  vfw_host_mux \
  vfw_counters \
  vfw_csr

# The top level's proof takes every part as a black box compared at its
# pins, since each part has a proof of its own. The other units with parts
# are proved with their parts put back.
PNR_BOXED := top
