// ============================================================================
// vfw_csr_lookup_cover.sv : register kinds decoded by vfw_csr_lookup
// ============================================================================

module vfw_csr_lookup_cover (
    input logic clk,
    input logic rst_n,

    input logic read_none,
    input logic read_occupancy,
    input logic read_hash_key,
    input logic read_timeout,
    input logic read_evict_idle,
    input logic read_random_limit,
    input logic read_miss_cap,
    input logic read_event_mask,
    input logic read_event_drops,
    input logic read_token_rate,
    input logic read_token_burst
);

  // ==========================================================================
  // Read decode
  // ==========================================================================

  cp_csr_lookup_read_none         : cover property (@(posedge clk) disable iff (!rst_n) read_none);
  cp_csr_lookup_read_occupancy    : cover property (@(posedge clk) disable iff (!rst_n) read_occupancy);
  cp_csr_lookup_read_hash_key     : cover property (@(posedge clk) disable iff (!rst_n) read_hash_key);
  cp_csr_lookup_read_timeout      : cover property (@(posedge clk) disable iff (!rst_n) read_timeout);
  cp_csr_lookup_read_evict_idle   : cover property (@(posedge clk) disable iff (!rst_n) read_evict_idle);
  cp_csr_lookup_read_random_limit : cover property (@(posedge clk) disable iff (!rst_n) read_random_limit);
  cp_csr_lookup_read_miss_cap     : cover property (@(posedge clk) disable iff (!rst_n) read_miss_cap);
  cp_csr_lookup_read_event_mask   : cover property (@(posedge clk) disable iff (!rst_n) read_event_mask);
  cp_csr_lookup_read_event_drops  : cover property (@(posedge clk) disable iff (!rst_n) read_event_drops);
  cp_csr_lookup_read_token_rate   : cover property (@(posedge clk) disable iff (!rst_n) read_token_rate);
  cp_csr_lookup_read_token_burst  : cover property (@(posedge clk) disable iff (!rst_n) read_token_burst);

endmodule

bind vfw_csr_lookup vfw_csr_lookup_cover u_csr_lookup_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .read_none        (read_kind == REG_NONE),
    .read_occupancy   (read_kind == REG_OCCUPANCY),
    .read_hash_key    (read_kind == REG_HASH_KEY),
    .read_timeout     (read_kind == REG_TIMEOUT),
    .read_evict_idle  (read_kind == REG_EVICT_IDLE),
    .read_random_limit(read_kind == REG_RANDOM_LIMIT),
    .read_miss_cap    (read_kind == REG_MISS_CAP),
    .read_event_mask  (read_kind == REG_EVENT_MASK),
    .read_event_drops (read_kind == REG_EVENT_DROPS),
    .read_token_rate  (read_kind == REG_TOKEN_RATE),
    .read_token_burst (read_kind == REG_TOKEN_BURST)
);
