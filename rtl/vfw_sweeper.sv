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
    parameter type         attach_rsp_t = vfw_attach_rsp_t,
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
    output logic                          lock_valid,
    input  logic                          lock_ready,
    output lock_req_t                     lock_req,
    input  logic                          lock_rsp_valid,
    input  lock_rsp_t                     lock_rsp,
    output logic                          release_valid,
    input  logic                          release_ready,
    output logic        [TrackerBits-1:0] release_entry,
    output logic                          release_revalidated,
    output logic                          attach_valid,
    input  logic                          attach_ready,
    output attach_t                       attach,
    input  attach_rsp_t                   attach_rsp,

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
  logic                 age_idle;
  logic                 walk_idle;
  logic                 walk_bucket_done;
  logic                 evict_take;
  logic                 capture_age;
  logic                 capture_walk;
  logic      [Ways-1:0] candidates;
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
      .age_idle        (age_idle),
      .walk_idle       (walk_idle),
      .walk_bucket_done(walk_bucket_done),
      .evict_take      (evict_take),
      .capture_age     (capture_age),
      .capture_walk    (capture_walk),
      .candidates      (candidates),
      .capture_last    (capture_last)
  );

  // ==========================================================================
  // Action stages
  // ==========================================================================

  // Aging and evictions share one stage and the walk has the other, so a
  // slow revalidating walk never holds aging back. Each holds its own lock
  // on a different key, so the two never act on one slot.
  localparam int unsigned Age = 0;
  localparam int unsigned Walk = 1;

  logic        [1:0]                     stage_idle;
  logic        [1:0]                     stage_capture;
  logic        [1:0]                     stage_op_valid;
  logic        [1:0]                     stage_op_ready;
  bank_req_t   [1:0]                     stage_op_req;
  logic        [1:0]                     stage_lock_valid;
  logic        [1:0]                     stage_lock_ready;
  lock_req_t   [1:0]                     stage_lock_req;
  logic        [1:0]                     stage_lock_rsp_valid;
  logic        [1:0]                     stage_release_valid;
  logic        [1:0]                     stage_release_ready;
  logic        [1:0][  TrackerBits-1:0]  stage_release_entry;
  logic        [1:0]                     stage_release_revalidated;
  logic        [1:0]                     stage_attach_valid;
  attach_t     [1:0]                     stage_attach;
  logic        [1:0]                     stage_acl_valid;
  acl_req_t    [1:0]                     stage_acl_req;
  logic        [1:0][1:0][SlotBits-1:0] stage_slot_ways;
  logic        [1:0]                     stage_write_done;
  logic        [1:0]                     stage_write_delete;
  vfw_delete_e [1:0]                     stage_write_reason;
  logic        [1:0]                     stage_walk_bucket_done;
  logic        [1:0]                     stage_evict_take;
  logic        [1:0]                     stage_evict_ready;
  logic        [1:0]                     stage_evict_rsp_valid;
  evict_rsp_t  [1:0]                     stage_evict_rsp;
  logic        [1:0]                     stage_scan_load;

  assign stage_capture[Age]  = capture_age;
  assign stage_capture[Walk] = capture_walk;

  for (genvar g = 0; g < 2; g++) begin : g_stage
    logic unused_stage;

    vfw_sweeper_action #(
        .CFG         (CFG),
        .WALK        (g == Walk),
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
        .capture            (stage_capture[g]),
        .candidates         (candidates),
        .capture_last       (capture_last),
        .idle               (stage_idle[g]),
        .walk_behind        (unused_stage),
        .walk_bucket_done   (stage_walk_bucket_done[g]),
        .evict_valid        (g == Age && evict_valid),
        .evict_ready        (stage_evict_ready[g]),
        .evict_take         (stage_evict_take[g]),
        .evict_req          (evict_req),
        .evict_rsp_valid    (stage_evict_rsp_valid[g]),
        .evict_rsp          (stage_evict_rsp[g]),
        .scan_valid         (g == Age && scan_valid),
        .scan_req           (scan_req),
        .scan_load          (stage_scan_load[g]),
        .op_valid           (stage_op_valid[g]),
        .op_ready           (stage_op_ready[g]),
        .op_req             (stage_op_req[g]),
        .op_rsp_valid       (op_rsp_valid),
        .op_rsp             (op_rsp),
        .lock_valid         (stage_lock_valid[g]),
        .lock_ready         (stage_lock_ready[g]),
        .lock_req           (stage_lock_req[g]),
        .lock_rsp_valid     (stage_lock_rsp_valid[g]),
        .lock_rsp           (lock_rsp),
        .release_valid      (stage_release_valid[g]),
        .release_ready      (stage_release_ready[g]),
        .release_entry      (stage_release_entry[g]),
        .release_revalidated(stage_release_revalidated[g]),
        .attach_valid       (stage_attach_valid[g]),
        .attach_ready       (g == Walk && attach_ready),
        .attach             (stage_attach[g]),
        .acl_valid          (stage_acl_valid[g]),
        .acl_ready          (g == Walk && acl_ready),
        .acl_req            (stage_acl_req[g]),
        .acl_rsp_valid      (g == Walk && acl_rsp_valid),
        .acl_rsp            (acl_rsp),
        .slot_ways          (stage_slot_ways[g]),
        .write_done         (stage_write_done[g]),
        .write_delete       (stage_write_delete[g]),
        .write_reason       (stage_write_reason[g])
    );
  end

  assign age_idle         = stage_idle[Age];
  assign walk_idle        = stage_idle[Walk];
  assign walk_bucket_done = stage_walk_bucket_done[Walk];
  assign scan_load        = stage_scan_load[Age];
  assign evict_take       = stage_evict_take[Age];
  assign evict_ready      = stage_evict_ready[Age];
  assign evict_rsp_valid  = stage_evict_rsp_valid[Age];
  assign evict_rsp        = stage_evict_rsp[Age];

  // Only the walk attaches and looks up
  assign attach_valid     = stage_attach_valid[Walk];
  assign attach           = stage_attach[Walk];
  assign acl_valid        = stage_acl_valid[Walk];
  assign acl_req          = stage_acl_req[Walk];

  // ==========================================================================
  // Shared ports
  // ==========================================================================

  // Table port: a request that the table has not taken keeps the port, and
  // the stages take turns otherwise
  logic op_waiting_q;
  logic op_walk_q;
  logic op_turn_q;
  logic op_walk;

  assign op_walk = op_waiting_q ? op_walk_q
      : stage_op_valid[Walk] && (!stage_op_valid[Age] || op_turn_q);
  assign op_valid = op_walk ? stage_op_valid[Walk] : stage_op_valid[Age];
  assign op_req = op_walk ? stage_op_req[Walk] : stage_op_req[Age];
  assign stage_op_ready[Age] = op_ready && !op_walk;
  assign stage_op_ready[Walk] = op_ready && op_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_waiting_q <= 1'b0;
      op_walk_q    <= 1'b0;
      op_turn_q    <= 1'b0;
    end else begin
      op_waiting_q <= op_valid && !op_ready;
      op_walk_q    <= op_walk;
      if (op_valid && op_ready) op_turn_q <= !op_walk;
    end
  end

  // Tracker locks: one at a time, so that the answer goes to the stage that
  // asked. The tracker answers in the next cycle, and the single stage never
  // asked in that cycle either.
  //
  // A stage asks only while the other holds no tracker entry, because the
  // lookup keeps the bucket places of one sweeper entry's first waiter. The
  // walk takes its entry after its ACL lookups, so aging waits at most for
  // one read, one write and one release of the walk.
  logic [1:0] lock_held_q;
  logic [1:0] lock_asks;
  logic       lock_walk;
  logic       lock_turn_q;
  logic       lock_walk_q;
  logic       lock_open_q;

  assign lock_asks[Age] = stage_lock_valid[Age] && !lock_held_q[Walk];
  assign lock_asks[Walk] = stage_lock_valid[Walk] && !lock_held_q[Age];
  assign lock_walk = lock_asks[Walk] && (!lock_asks[Age] || lock_turn_q);
  assign lock_valid = lock_asks != '0 && !lock_open_q;
  assign lock_req = lock_walk ? stage_lock_req[Walk] : stage_lock_req[Age];
  assign stage_lock_ready[Age] = lock_ready && !lock_open_q && lock_asks[Age] && !lock_walk;
  assign stage_lock_ready[Walk] = lock_ready && !lock_open_q && lock_walk;
  assign stage_lock_rsp_valid[Age] = lock_rsp_valid && !lock_walk_q;
  assign stage_lock_rsp_valid[Walk] = lock_rsp_valid && lock_walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_turn_q <= 1'b0;
      lock_walk_q <= 1'b0;
      lock_open_q <= 1'b0;
    end else begin
      if (lock_valid && lock_ready) begin
        lock_open_q <= 1'b1;
        lock_turn_q <= !lock_walk;
        lock_walk_q <= lock_walk;
      end else if (lock_rsp_valid) begin
        lock_open_q <= 1'b0;
      end
    end
  end

  // Entry held from a granted lock to its release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_held_q <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        if (stage_lock_rsp_valid[g] && lock_rsp.result == LOCK_GRANTED) begin
          lock_held_q[g] <= 1'b1;
        end else if (stage_release_valid[g] && stage_release_ready[g]) begin
          lock_held_q[g] <= 1'b0;
        end
      end
    end
  end

  // Releases
  logic release_walk;
  logic release_turn_q;

  assign release_walk = stage_release_valid[Walk] && (!stage_release_valid[Age] || release_turn_q);
  assign release_valid = stage_release_valid[Age] || stage_release_valid[Walk];
  assign release_entry = release_walk ? stage_release_entry[Walk] : stage_release_entry[Age];
  assign release_revalidated = release_walk ? stage_release_revalidated[Walk]
      : stage_release_revalidated[Age];
  assign stage_release_ready[Age] = release_ready && !release_walk;
  assign stage_release_ready[Walk] = release_ready && release_walk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_turn_q <= 1'b0;
    end else if (release_valid && release_ready) begin
      release_turn_q <= !release_walk;
    end
  end

  // ==========================================================================
  // Delete events
  // ==========================================================================

  vfw_sweeper_events #(
      .event_t     (event_t),
      .attach_rsp_t(attach_rsp_t)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .age_slot_ways    (stage_slot_ways[Age]),
      .age_write_done   (stage_write_done[Age]),
      .age_write_delete (stage_write_delete[Age]),
      .age_write_reason (stage_write_reason[Age]),
      .walk_slot_ways   (stage_slot_ways[Walk]),
      .walk_write_done  (stage_write_done[Walk]),
      .walk_write_delete(stage_write_delete[Walk]),
      .walk_write_reason(stage_write_reason[Walk]),
      .attach_valid     (attach_valid),
      .attach_ready     (attach_ready),
      .attach_rsp       (attach_rsp),
      .flush_ways       (flush_ways),
      .flush_valid      (flush_valid),
      .event_valid      (event_valid),
      .event_out        (event_out)
  );

  // Outputs of the stages that have no use on the other side
  logic unused_outputs;

  assign unused_outputs = ^{stage_walk_bucket_done[Age], stage_evict_take[Walk],
                            stage_evict_ready[Walk], stage_evict_rsp_valid[Walk],
                            stage_evict_rsp[Walk], stage_scan_load[Walk], stage_attach_valid[Age],
                            stage_attach[Age], stage_acl_valid[Age], stage_acl_req[Age]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // A stage may still be busy at a flush event, since a flush cancels it
  // only at its lock step. It must hold no tracker entry, and no delete of
  // its own may meet the event, neither in that cycle nor held from the one
  // before.
  logic sweeper_delete;
  logic both_deleted_q;

  assign sweeper_delete = (stage_write_done[Age] && stage_write_delete[Age])
      || (stage_write_done[Walk] && stage_write_delete[Walk])
      || (attach_valid && attach_ready && attach_rsp.doomed);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      both_deleted_q <= 1'b0;
    end else begin
      both_deleted_q <= stage_write_done[Age] && stage_write_delete[Age]
          && ((stage_write_done[Walk] && stage_write_delete[Walk])
          || (attach_valid && attach_ready && attach_rsp.doomed));
    end
  end

  a_flush_event_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> lock_held_q == '0 && !sweeper_delete && !both_deleted_q)
  else $error("flush event while a sweeper stage holds an entry or deletes");

  a_one_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n) lock_held_q != 2'b11)
  else $error("both stages hold a tracker entry");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_release_valid & ~lock_held_q) == '0)
  else $error("stage releases an entry it does not hold");

  a_lock_answer_open :
  assert property (@(posedge clk) disable iff (!rst_n) lock_rsp_valid |-> lock_open_q)
  else $error("lock answer with no request open");

  a_walk_stage_no_evict :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_evict_rsp_valid[Walk] && !stage_scan_load[Walk])
  else $error("walk stage took an eviction or a scan read");

  a_age_stage_no_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !stage_attach_valid[Age] && !stage_acl_valid[Age])
  else $error("aging stage sent an order or an ACL lookup");

`endif

endmodule
