// ============================================================================
// vfw_cover_points.sv : test plan cover points at the engine top
// ============================================================================

module vfw_cover_points
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_sweep_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window releases, as counted
    input logic      [Ports-1:0] fate_valid,
    input vfw_fate_t [Ports-1:0] fate,
    input logic      [Ports-1:0] window_full,
    input logic      [Ports-1:0] host_cut,

    // Parser descriptors
    input logic      [Ports-1:0] desc_valid,
    input vfw_desc_t [Ports-1:0] desc,

    // Connection table inserts
    input vfw_overflow_e   overflow,
    input logic            insert_rsp_valid,
    input vfw_insert_rsp_t insert_rsp,

    // Admission answers
    input logic           admit_valid,
    input vfw_admit_rsp_t admit,

    // Miss tracker match stage
    input logic            match_valid,
    input logic            match_append,
    input logic            match_busy,
    input vfw_lookup_req_t match_req,
    input logic            flushing,
    input logic            tracker_empty,

    // State stage
    input logic           outcome_valid,
    input vfw_state_op_e  outcome_kind,
    input logic           outcome_doom,
    input logic           forward_used,

    // Policy loader
    input logic            generation,
    input logic      [1:0] generation_busy,
    input logic            walk_start,
    input logic            walk_revalidate,
    input vfw_load_error_e load_result,

    // Event sources
    input logic       [EventSources-1:0] event_valid,
    input vfw_event_t [EventSources-1:0] event_in
);

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic dropped_for(vfw_reason_e reason, logic [Ports-1:0] valid,
                                       vfw_fate_t [Ports-1:0] fates);
    logic hit;
    hit = 1'b0;
    for (int p = 0; p < Ports; p++) begin
      hit |= valid[p] && fates[p].dropped && fates[p].reason == reason;
    end
    return hit;
  endfunction

  function automatic logic deleted_for(vfw_delete_e detail, logic [EventSources-1:0] valid,
                                       vfw_event_t [EventSources-1:0] events);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < EventSources; s++) begin
      hit |= valid[s] && events[s].kind == EVENT_DELETE && events[s].detail == 4'(detail);
    end
    return hit;
  endfunction

  function automatic logic raised(vfw_event_e kind, logic [EventSources-1:0] valid,
                                  vfw_event_t [EventSources-1:0] events);
    logic hit;
    hit = 1'b0;
    for (int s = 0; s < EventSources; s++) begin
      hit |= valid[s] && events[s].kind == kind;
    end
    return hit;
  endfunction

  logic [Ports-1:0] ipv6_too_deep;
  logic [Ports-1:0] nonfirst_ipv4;
  logic [Ports-1:0] nonfirst_ipv6;
  logic [Ports-1:0] double_tag;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      ipv6_too_deep[p] = desc_valid[p] && desc[p].status == PARSE_TOO_DEEP && desc[p].ipv6;
      nonfirst_ipv4[p] = desc_valid[p] && desc[p].frag == FRAG_NONFIRST && !desc[p].ipv6;
      nonfirst_ipv6[p] = desc_valid[p] && desc[p].frag == FRAG_NONFIRST && desc[p].ipv6;
      double_tag[p]    = desc_valid[p] && desc[p].status == PARSE_OK
          && desc[p].vlan_outer.valid && desc[p].vlan_inner.valid;
    end
  end

  logic generation_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) generation_q <= 1'b0;
    else generation_q <= generation;
  end

  // ==========================================================================
  // Drop reasons
  // ==========================================================================

  // A frame refused for want of a window slot has no fate, so its count comes
  // from the refusal itself. Reason 15 is reserved and never counted.
  // verilog_format: off
  cp_drop_window_full      : cover property (@(posedge clk) disable iff (!rst_n) |window_full);
  cp_drop_no_buffer        : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_NO_BUFFER, fate_valid, fate));
  cp_drop_rx_error         : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_RX_ERROR, fate_valid, fate));
  cp_drop_malformed        : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_MALFORMED, fate_valid, fate));
  cp_drop_too_deep         : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_TOO_DEEP, fate_valid, fate));
  cp_drop_non_ip           : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_NON_IP, fate_valid, fate));
  cp_drop_acl_deny         : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_ACL_DENY, fate_valid, fate));
  cp_drop_tcp_no_conn      : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_TCP_NO_CONN, fate_valid, fate));
  cp_drop_tcp_invalid      : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_TCP_INVALID, fate_valid, fate));
  cp_drop_table_full       : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_TABLE_FULL, fate_valid, fate));
  cp_drop_classifier_busy  : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_CLASSIFIER_BUSY, fate_valid, fate));
  cp_drop_not_ready        : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_NOT_READY, fate_valid, fate));
  cp_drop_admission        : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_ADMISSION, fate_valid, fate));
  cp_drop_revalidated      : cover property (@(posedge clk) disable iff (!rst_n) dropped_for(DROP_REVALIDATED, fate_valid, fate));
  cp_mirror_copy_cut       : cover property (@(posedge clk) disable iff (!rst_n) |host_cut);
  // verilog_format: on

  // ==========================================================================
  // Parse depth and fragments
  // ==========================================================================

  // verilog_format: off
  cp_ipv6_past_depth       : cover property (@(posedge clk) disable iff (!rst_n) |ipv6_too_deep);
  cp_nonfirst_fragment_v4  : cover property (@(posedge clk) disable iff (!rst_n) |nonfirst_ipv4);
  cp_nonfirst_fragment_v6  : cover property (@(posedge clk) disable iff (!rst_n) |nonfirst_ipv6);
  cp_two_tags              : cover property (@(posedge clk) disable iff (!rst_n) |double_tag);
  // verilog_format: on

  // ==========================================================================
  // Full table under each overflow policy
  // ==========================================================================

  // verilog_format: off
  cp_full_refuse           : cover property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid && insert_rsp.result == INSERT_FULL && overflow == OVERFLOW_REFUSE);
  cp_full_evict            : cover property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid && insert_rsp.result == INSERT_EVICT && overflow == OVERFLOW_EVICT);
  cp_full_random           : cover property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid && insert_rsp.result == INSERT_FULL && overflow == OVERFLOW_RANDOM);
  cp_ipv6_pair_written     : cover property (@(posedge clk) disable iff (!rst_n) insert_rsp_valid && insert_rsp.result == INSERT_WRITTEN && insert_rsp.pair);
  cp_admit_token_refused   : cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit.result == ADMIT_TOKEN);
  cp_admit_random_refused  : cover property (@(posedge clk) disable iff (!rst_n) admit_valid && admit.result == ADMIT_RANDOM);
  // verilog_format: on

  // ==========================================================================
  // Miss merge, early SYN-ACK, flush, provisional connections
  // ==========================================================================

  // verilog_format: off
  cp_merge                 : cover property (@(posedge clk) disable iff (!rst_n) match_valid && match_append);
  cp_syn_ack_early         : cover property (@(posedge clk) disable iff (!rst_n) match_valid && match_append && match_req.rec.seg.tcp && match_req.rec.seg.kind == SEG_SYN_ACK);
  cp_tracker_full          : cover property (@(posedge clk) disable iff (!rst_n) match_valid && match_busy);
  cp_flush_pending         : cover property (@(posedge clk) disable iff (!rst_n) flushing && !tracker_empty);
  cp_error_ends_provisional: cover property (@(posedge clk) disable iff (!rst_n) outcome_valid && outcome_kind == OP_APPLY && outcome_doom);
  cp_state_forwarded       : cover property (@(posedge clk) disable iff (!rst_n) forward_used);
  // verilog_format: on

  // ==========================================================================
  // Commits
  // ==========================================================================

  // verilog_format: off
  cp_commit_in_flight      : cover property (@(posedge clk) disable iff (!rst_n) generation != generation_q && generation_busy[generation_q]);
  cp_walk_revalidate       : cover property (@(posedge clk) disable iff (!rst_n) walk_start && walk_revalidate);
  cp_load_no_row           : cover property (@(posedge clk) disable iff (!rst_n) load_result == LOAD_ERR_NO_ROW);
  // verilog_format: on

  // ==========================================================================
  // Events
  // ==========================================================================

  // verilog_format: off
  cp_event_create          : cover property (@(posedge clk) disable iff (!rst_n) raised(EVENT_CREATE, event_valid, event_in));
  cp_event_deny            : cover property (@(posedge clk) disable iff (!rst_n) raised(EVENT_DENY, event_valid, event_in));
  cp_delete_idle           : cover property (@(posedge clk) disable iff (!rst_n) deleted_for(DELETE_IDLE, event_valid, event_in));
  cp_delete_tcp_close      : cover property (@(posedge clk) disable iff (!rst_n) deleted_for(DELETE_TCP_CLOSE, event_valid, event_in));
  cp_delete_evict          : cover property (@(posedge clk) disable iff (!rst_n) deleted_for(DELETE_EVICT, event_valid, event_in));
  cp_delete_revalidate     : cover property (@(posedge clk) disable iff (!rst_n) deleted_for(DELETE_REVALIDATE, event_valid, event_in));
  cp_delete_flush          : cover property (@(posedge clk) disable iff (!rst_n) deleted_for(DELETE_FLUSH, event_valid, event_in));
  // verilog_format: on

endmodule

// ============================================================================
// Binding
// ============================================================================

bind vfw_top vfw_cover_points u_cover_points (
    .clk             (clk),
    .rst_n           (rst_sync_n),
    .fate_valid      (fate_valid),
    .fate            (fate),
    .window_full     (window_full),
    .host_cut        (host_cut),
    .desc_valid      ({g_port[1].u_parser.desc_valid, g_port[0].u_parser.desc_valid}),
    .desc            ({g_port[1].u_parser.desc, g_port[0].u_parser.desc}),
    .overflow        (overflow_policy),
    .insert_rsp_valid(u_conn_table.insert_rsp_valid),
    .insert_rsp      (u_conn_table.insert_rsp),
    .admit_valid     (u_lookup.u_admission.rsp_valid),
    .admit           (u_lookup.u_admission.rsp),
    .match_valid     (u_lookup.u_tracker.match_valid),
    .match_append    (u_lookup.u_tracker.match_append),
    .match_busy      (u_lookup.u_tracker.match_busy),
    .match_req       (u_lookup.u_tracker.match_req),
    .flushing        (u_lookup.u_tracker.flushing),
    .tracker_empty   (u_lookup.u_tracker.empty),
    .outcome_valid   (u_lookup.u_state.u_outcome.valid),
    .outcome_kind    (u_lookup.u_state.u_outcome.op.kind),
    .outcome_doom    (u_lookup.u_state.u_outcome.doom),
    .forward_used    (u_lookup.u_state.use_newer_q && u_lookup.u_state.forward_valid_q),
    .generation      (u_policy_loader.generation),
    .generation_busy (u_policy_loader.generation_busy),
    .walk_start      (u_policy_loader.walk_start),
    .walk_revalidate (u_policy_loader.walk_revalidate),
    .load_result     (u_policy_loader.result_q),
    .event_valid     (u_events.event_valid),
    .event_in        (u_events.event_in)
);
