// ============================================================================
// vfw_sweeper.sv : aging and commit walk over the connection table
// ============================================================================

module vfw_sweeper
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter int unsigned FORCE_CYCLES = 64,
    parameter int unsigned RETRY_CYCLES = 8,
    parameter type         bank_req_t   = vfw_bank_req_t,
    parameter type         bank_rsp_t   = vfw_bank_rsp_t,
    parameter type         lock_req_t   = vfw_lock_req_t,
    parameter type         lock_rsp_t   = vfw_lock_rsp_t,
    parameter type         attach_t     = vfw_attach_cmd_t,
    parameter type         acl_req_t    = vfw_acl_req_t,
    parameter type         acl_rsp_t    = vfw_acl_rsp_t,
    parameter type         event_t      = vfw_event_t,
    parameter type         evict_req_t  = vfw_evict_req_t,
    parameter type         evict_rsp_t  = vfw_evict_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Settings
    input logic        [TimestampBits-1:0]                    now,
    input logic        [ TimeoutCount-1:0][TimestampBits-1:0] timeouts,
    input logic        [TimestampBits-1:0]                    evict_idle,
    input vfw_action_e [        Zones-1:0]                    no_match,
    input logic                                               generation,
    input logic        [    CFG.rules-1:0]                    members,
    input logic                                               table_ready,
    input logic                                               flushing,

    // Commit walk
    input  logic walk_start,
    input  logic walk_revalidate,
    output logic walk_done,

    // Eviction for an insert that found both buckets full
    input  logic       evict_valid,
    output logic       evict_ready,
    input  evict_req_t evict_req,
    output logic       evict_rsp_valid,
    output evict_rsp_t evict_rsp,

    // Banks that no lookup or insert wants in this cycle
    input logic [Banks-1:0] bank_spare,

    // Connection table operations
    output logic      op_valid,
    input  logic      op_ready,
    output bank_req_t op_req,
    input  logic      op_rsp_valid,
    input  bank_rsp_t op_rsp,

    // Tracker locks, releases and orders to attached entries
    output logic                        lock_valid,
    input  logic                        lock_ready,
    output lock_req_t                   lock_req,
    input  logic                        lock_rsp_valid,
    input  lock_rsp_t                   lock_rsp,
    output logic                        release_valid,
    input  logic                        release_ready,
    output logic      [TrackerBits-1:0] release_entry,
    output logic                        release_revalidated,
    output logic                        attach_valid,
    input  logic                        attach_ready,
    output attach_t                     attach,
    input  logic                        attach_doomed,

    // ACL lookups of the revalidating walk
    output logic     acl_valid,
    input  logic     acl_ready,
    output acl_req_t acl_req,
    input  logic     acl_rsp_valid,
    input  acl_rsp_t acl_rsp,

    // Delete events, with those of the connections a flush removes
    input  logic                       flush_valid,
    input  logic   [1:0][SlotBits-1:0] flush_ways,
    output logic                       event_valid,
    output event_t                     event_out
);

  // ==========================================================================
  // Scan cursors
  // ==========================================================================

  logic                 revalidate;
  logic                 scan_valid;
  bank_req_t            scan_req;
  logic                 scan_load;
  logic                 action_idle;
  logic                 walk_behind;
  logic                 walk_bucket_done;
  logic                 evict_take;
  logic                 capture;
  logic      [Ways-1:0] candidates;
  logic                 capture_walk;
  logic                 capture_last;

  vfw_sweeper_scan #(
      .CFG         (CFG),
      .FORCE_CYCLES(FORCE_CYCLES),
      .bank_req_t  (bank_req_t),
      .bank_rsp_t  (bank_rsp_t)
  ) u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .now             (now),
      .timeouts        (timeouts),
      .table_ready     (table_ready),
      .flushing        (flushing),
      .walk_start      (walk_start),
      .walk_revalidate (walk_revalidate),
      .walk_done       (walk_done),
      .revalidate      (revalidate),
      .bank_spare      (bank_spare),
      .scan_valid      (scan_valid),
      .scan_req        (scan_req),
      .scan_load       (scan_load),
      .op_rsp_valid    (op_rsp_valid),
      .op_rsp          (op_rsp),
      .action_idle     (action_idle),
      .walk_behind     (walk_behind),
      .walk_bucket_done(walk_bucket_done),
      .evict_take      (evict_take),
      .capture         (capture),
      .candidates      (candidates),
      .capture_walk    (capture_walk),
      .capture_last    (capture_last)
  );

  // ==========================================================================
  // Action stage
  // ==========================================================================

  logic        [1:0][SlotBits-1:0] slot_ways;
  logic                            write_done;
  logic                            write_delete;
  vfw_delete_e                     write_reason;

  vfw_sweeper_action #(
      .CFG         (CFG),
      .RETRY_CYCLES(RETRY_CYCLES),
      .bank_req_t  (bank_req_t),
      .bank_rsp_t  (bank_rsp_t),
      .lock_req_t  (lock_req_t),
      .lock_rsp_t  (lock_rsp_t),
      .attach_t    (attach_t),
      .acl_req_t   (acl_req_t),
      .acl_rsp_t   (acl_rsp_t),
      .evict_req_t (evict_req_t),
      .evict_rsp_t (evict_rsp_t)
  ) u_action (
      .clk                (clk),
      .rst_n              (rst_n),
      .now                (now),
      .timeouts           (timeouts),
      .evict_idle         (evict_idle),
      .no_match           (no_match),
      .generation         (generation),
      .members            (members),
      .flushing           (flushing),
      .revalidate         (revalidate),
      .capture            (capture),
      .candidates         (candidates),
      .capture_walk       (capture_walk),
      .capture_last       (capture_last),
      .idle               (action_idle),
      .walk_behind        (walk_behind),
      .walk_bucket_done   (walk_bucket_done),
      .evict_valid        (evict_valid),
      .evict_ready        (evict_ready),
      .evict_take         (evict_take),
      .evict_req          (evict_req),
      .evict_rsp_valid    (evict_rsp_valid),
      .evict_rsp          (evict_rsp),
      .scan_valid         (scan_valid),
      .scan_req           (scan_req),
      .scan_load          (scan_load),
      .op_valid           (op_valid),
      .op_ready           (op_ready),
      .op_req             (op_req),
      .op_rsp_valid       (op_rsp_valid),
      .op_rsp             (op_rsp),
      .lock_valid         (lock_valid),
      .lock_ready         (lock_ready),
      .lock_req           (lock_req),
      .lock_rsp_valid     (lock_rsp_valid),
      .lock_rsp           (lock_rsp),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_entry      (release_entry),
      .release_revalidated(release_revalidated),
      .attach_valid       (attach_valid),
      .attach_ready       (attach_ready),
      .attach             (attach),
      .acl_valid          (acl_valid),
      .acl_ready          (acl_ready),
      .acl_req            (acl_req),
      .acl_rsp_valid      (acl_rsp_valid),
      .acl_rsp            (acl_rsp),
      .slot_ways          (slot_ways),
      .write_done         (write_done),
      .write_delete       (write_delete),
      .write_reason       (write_reason)
  );

  // ==========================================================================
  // Delete events
  // ==========================================================================

  vfw_sweeper_events #(
      .event_t(event_t)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_ways    (slot_ways),
      .write_done   (write_done),
      .write_delete (write_delete),
      .write_reason (write_reason),
      .attach_valid (attach_valid),
      .attach_ready (attach_ready),
      .attach_doomed(attach_doomed),
      .flush_ways   (flush_ways),
      .flush_valid  (flush_valid),
      .event_valid  (event_valid),
      .event_out    (event_out)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_flush_event_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> action_idle && !attach_valid)
  else $error("flush event while the sweeper works");

`endif

endmodule
