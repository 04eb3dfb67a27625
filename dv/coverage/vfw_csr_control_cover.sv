// ============================================================================
// vfw_csr_control_cover.sv : register kinds decoded by vfw_csr_control
// ============================================================================

module vfw_csr_control_cover (
    input logic clk,
    input logic rst_n,

    input logic read_none,
    input logic read_id,
    input logic read_config_rules,
    input logic read_config_slots,
    input logic read_ctrl,
    input logic read_status,
    input logic read_irq_status,
    input logic read_irq_enable,
    input logic read_buf_reserve0,
    input logic read_buf_reserve1,
    input logic read_buf_free,
    input logic read_tick_divider,
    input logic read_zone_cfg,
    input logic read_vlan_map0,
    input logic read_vlan_map1,
    input logic read_zone_defaults
);

  // ==========================================================================
  // Read decode
  // ==========================================================================

  cp_csr_control_read_none          : cover property (@(posedge clk) disable iff (!rst_n) read_none);
  cp_csr_control_read_id            : cover property (@(posedge clk) disable iff (!rst_n) read_id);
  cp_csr_control_read_config_rules  : cover property (@(posedge clk) disable iff (!rst_n) read_config_rules);
  cp_csr_control_read_config_slots  : cover property (@(posedge clk) disable iff (!rst_n) read_config_slots);
  cp_csr_control_read_ctrl          : cover property (@(posedge clk) disable iff (!rst_n) read_ctrl);
  cp_csr_control_read_status        : cover property (@(posedge clk) disable iff (!rst_n) read_status);
  cp_csr_control_read_irq_status    : cover property (@(posedge clk) disable iff (!rst_n) read_irq_status);
  cp_csr_control_read_irq_enable    : cover property (@(posedge clk) disable iff (!rst_n) read_irq_enable);
  cp_csr_control_read_buf_reserve0  : cover property (@(posedge clk) disable iff (!rst_n) read_buf_reserve0);
  cp_csr_control_read_buf_reserve1  : cover property (@(posedge clk) disable iff (!rst_n) read_buf_reserve1);
  cp_csr_control_read_buf_free      : cover property (@(posedge clk) disable iff (!rst_n) read_buf_free);
  cp_csr_control_read_tick_divider  : cover property (@(posedge clk) disable iff (!rst_n) read_tick_divider);
  cp_csr_control_read_zone_cfg      : cover property (@(posedge clk) disable iff (!rst_n) read_zone_cfg);
  cp_csr_control_read_vlan_map0     : cover property (@(posedge clk) disable iff (!rst_n) read_vlan_map0);
  cp_csr_control_read_vlan_map1     : cover property (@(posedge clk) disable iff (!rst_n) read_vlan_map1);
  cp_csr_control_read_zone_defaults : cover property (@(posedge clk) disable iff (!rst_n) read_zone_defaults);

endmodule

bind vfw_csr_control vfw_csr_control_cover u_csr_control_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .read_none         (read_kind == REG_NONE),
    .read_id           (read_kind == REG_ID),
    .read_config_rules (read_kind == REG_CONFIG_RULES),
    .read_config_slots (read_kind == REG_CONFIG_SLOTS),
    .read_ctrl         (read_kind == REG_CTRL),
    .read_status       (read_kind == REG_STATUS),
    .read_irq_status   (read_kind == REG_IRQ_STATUS),
    .read_irq_enable   (read_kind == REG_IRQ_ENABLE),
    .read_buf_reserve0 (read_kind == REG_BUF_RESERVE0),
    .read_buf_reserve1 (read_kind == REG_BUF_RESERVE1),
    .read_buf_free     (read_kind == REG_BUF_FREE),
    .read_tick_divider (read_kind == REG_TICK_DIVIDER),
    .read_zone_cfg     (read_kind == REG_ZONE_CFG),
    .read_vlan_map0    (read_kind == REG_VLAN_MAP0),
    .read_vlan_map1    (read_kind == REG_VLAN_MAP1),
    .read_zone_defaults(read_kind == REG_ZONE_DEFAULTS)
);
