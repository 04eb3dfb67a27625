// ============================================================================
// vfw_egress_window_bind.sv : attaches the order checker to every window
// ============================================================================

bind vfw_egress_window vfw_egress_window_check #(
    .DEPTH(DEPTH),
    .PORT (PORT)
) u_order_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_req     (alloc_req),
    .alloc_grant   (alloc_grant),
    .alloc_index   (alloc_index),
    .decision_valid(decision_valid),
    .decision      (decision),
    .eof_valid     (eof_valid),
    .eof           (eof),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd           (cmd),
    .done_valid    (done_valid),
    .done_index    (done_index),
    .fate_valid    (fate_valid),
    .fate          (fate),
    .tail_q        (tail_q),
    .head_q        (head_q),
    .done_q        (done_q),
    .retire_q      (retire_q),
    .decided_q     (decided_q),
    .ended_q       (ended_q),
    .discarded_q   (discarded_q),
    .no_buffer_q   (no_buffer_q)
);
