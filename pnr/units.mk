# ============================================================================
# units.mk : units laid out alone and their parameters
# ============================================================================

# Each unit is an instance of the engine (or of its lookup core and
# connection table) at the layout size, with the parameters that the
# instance gets there. Units of two instances are laid out once, as port 0.
# The list runs from the smallest unit to the largest.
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
  parser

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
