// ============================================================================
// vfw_sweeper_action.sv : sweeper action stage on one bucket
// ============================================================================

module vfw_sweeper_action
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter bit          WALK         = 1'b0,
    parameter int unsigned RETRY_CYCLES = 8,
    parameter type         bank_req_t   = vfw_bank_req_t,
    parameter type         bank_rsp_t   = vfw_bank_rsp_t,
    parameter type         lock_req_t   = vfw_lock_req_t,
    parameter type         lock_rsp_t   = vfw_lock_rsp_t,
    parameter type         attach_t     = vfw_attach_cmd_t,
    parameter type         acl_req_t    = vfw_acl_req_t,
    parameter type         acl_rsp_t    = vfw_acl_rsp_t,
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
    input logic                                               flushing,
    input logic                                               revalidate,

    // Buckets with work from the scan
    input  logic            capture,
    input  logic [Ways-1:0] candidates,
    input  logic            capture_last,
    output logic            idle,
    output logic            walk_behind,
    output logic            walk_bucket_done,

    // Eviction for an insert that found both buckets full
    input  logic       evict_valid,
    output logic       evict_ready,
    output logic       evict_take,
    input  evict_req_t evict_req,
    output logic       evict_rsp_valid,
    output evict_rsp_t evict_rsp,

    // Connection table operations, shared with the scan reads
    input  logic      scan_valid,
    input  bank_req_t scan_req,
    output logic      scan_load,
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

    // ACL lookups of the revalidating walk
    output logic     acl_valid,
    input  logic     acl_ready,
    output acl_req_t acl_req,
    input  logic     acl_rsp_valid,
    input  acl_rsp_t acl_rsp,

    // Slot under way and its answered write or delete
    output logic        [1:0][SlotBits-1:0] slot_ways,
    output logic                            write_done,
    output logic                            write_delete,
    output vfw_delete_e                     write_reason
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RetryBits = $clog2(RETRY_CYCLES + 1);

  typedef logic [Ways-1:0][SlotBits-1:0] bucket_t;

  // ==========================================================================
  // State
  // ==========================================================================

  typedef enum logic [3:0] {
    ACT_IDLE       = 4'd0,
    ACT_PICK       = 4'd1,
    ACT_LOCK       = 4'd2,
    ACT_LOCK_WAIT  = 4'd3,
    ACT_RETRY      = 4'd4,
    ACT_READ       = 4'd5,
    ACT_READ_WAIT  = 4'd6,
    ACT_ACL        = 4'd7,
    ACT_ACL_WAIT   = 4'd8,
    ACT_WRITE      = 4'd9,
    ACT_WRITE_WAIT = 4'd10,
    ACT_ATTACH     = 4'd11,
    ACT_RELEASE    = 4'd12,
    ACT_EVICT_READ = 4'd13,
    ACT_EVICT_WAIT = 4'd14,
    ACT_REVALIDATE = 4'd15
  } act_state_e;

  act_state_e                            act_q;
  logic                                  act_walk;
  logic                                  act_evict;
  logic                                  act_evict_q;
  logic                                  evict_failed_q;
  logic              [  TrackerBits-1:0] evict_tag_q;
  logic              [      WayBits-1:0] evict_way_q;
  logic                                  evict_pair_q;
  logic                                  act_last_q;
  logic              [         Ways-1:0] mask_q;
  logic              [     BankBits-1:0] act_bank_q;
  logic              [BucketRowBits-1:0] act_row_q;
  bucket_t                               bucket_q;
  logic              [      WayBits-1:0] way_q;
  logic              [  TrackerBits-1:0] entry_q;
  logic                                  attached_q;
  logic                                  delete_q;
  vfw_delete_e                           reason_q;
  logic              [    RetryBits-1:0] retry_q;
  logic              [              1:0] acl_need_q;
  logic              [              1:0] acl_sent_q;
  logic              [              1:0] acl_got_q;
  vfw_dir_decision_t [              1:0] verdict_q;

  vfw_slot_t                             slot;
  vfw_slot_high_t                        high;
  vfw_key_t                              key;

  // The walk has a stage of its own, and aging shares the other with
  // evictions
  assign act_walk  = WALK;
  assign act_evict = !WALK && act_evict_q;

  assign slot = vfw_slot_t'(bucket_q[way_q]);
  assign high = vfw_slot_high_t'(bucket_q[way_q|WayBits'(1)]);
  assign key  = slot_key(slot, high);

  // ==========================================================================
  // Table port
  // ==========================================================================

  // Request register: one request held stable until the table takes it. The
  // action stage goes first, and a scan read takes the port otherwise.
  logic action_op_want;
  logic op_fire;
  logic op_load;

  assign action_op_want = act_q == ACT_READ || act_q == ACT_WRITE || act_q == ACT_EVICT_READ;
  assign op_fire = op_valid && op_ready;
  assign op_load = !op_valid || op_fire;
  assign scan_load = op_load && !action_op_want && scan_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid <= 1'b0;
    end else if (op_load) begin
      op_valid <= action_op_want || scan_load;
    end
  end

  always_ff @(posedge clk) begin
    if (op_load) begin
      if (action_op_want) begin
        op_req.op   <= (act_q != ACT_WRITE) ? BANK_READ
            : (WALK && !delete_q) ? BANK_WRITE : BANK_DELETE;
        op_req.bank <= act_bank_q;
        op_req.row  <= act_row_q;
        op_req.way  <= (act_q == ACT_EVICT_READ) ? '0 : way_q;
        op_req.pair <= (act_q != ACT_EVICT_READ) && slot.ipv6;
        // Aging only deletes, and a delete carries no data
        op_req.data <= WALK ? {bucket_q[way_q|WayBits'(1)], bucket_q[way_q]} : '0;
        op_req.tag  <= BankTagBits'((1 << SweepTagAction) | (int'(WALK) << SweepTagWalk));
      end else begin
        op_req <= scan_req;
      end
    end
  end

  // ==========================================================================
  // Scan answers and evictions
  // ==========================================================================

  assign idle        = act_q == ACT_IDLE;
  assign walk_behind = act_q != ACT_IDLE && act_walk;

  // An eviction goes ahead of scan work. Its bucket is read again first,
  // and the first ways among the ways named are taken.
  logic [Ways-1:0] evict_named;
  logic [Ways-1:0] evict_candidates;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      evict_named[w] = (WayBits'(w) == evict_way_q)
          || (evict_pair_q && (WayBits'(w) == (evict_way_q | WayBits'(1))));
      evict_candidates[w] = !WALK && evict_named[w] && first_way(vfw_slot_t'(op_rsp.ways[w]));
    end
  end

  // An eviction is taken during a flush too, and fails at its lock, because
  // the insert that waits for it holds the flush back
  assign evict_ready = !WALK && act_q == ACT_IDLE;
  assign evict_take  = evict_valid && evict_ready;

  // ==========================================================================
  // Slot under way
  // ==========================================================================

  // First set way of the remaining candidates
  logic [WayBits-1:0] next_way;

  always_comb begin
    next_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (mask_q[w]) next_way = WayBits'(w);
    end
  end

  // Re-read under the lock
  logic           action_rsp;
  vfw_slot_t      again;
  vfw_slot_high_t again_high;
  logic           confirmed;

  assign action_rsp = op_rsp_valid && op_rsp.tag[SweepTagAction] && op_rsp.tag[SweepTagWalk] == WALK;
  assign again = vfw_slot_t'(op_rsp.ways[way_q]);
  assign again_high = vfw_slot_high_t'(op_rsp.ways[way_q|WayBits'(1)]);
  // Decisions on the slot under way
  vfw_slot_t       retagged;
  vfw_slot_t       revalidated;
  logic            denied;
  logic      [1:0] acl_dirs;
  logic      [1:0] first_retire;

  vfw_sweeper_slot #(
      .CFG(CFG)
  ) u_slot (
      .first       (slot),
      .first_high  (high),
      .again       (again),
      .again_high  (again_high),
      .now         (now),
      .timeouts    (timeouts),
      .evict_idle  (evict_idle),
      .walk        (act_walk),
      .evict       (act_evict),
      .generation  (generation),
      .members     (members),
      .verdicts    (verdict_q),
      .acl_need    (acl_need_q),
      .confirmed   (confirmed),
      .retagged    (retagged),
      .first_retire(first_retire),
      .acl_dirs    (acl_dirs),
      .denied      (denied),
      .revalidated (revalidated)
  );

  // A new decision of an ICMP direction keeps the {type, code} that its
  // lookups take
  vfw_dir_decision_t [1:0] icmp_source;

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      vfw_dir_state_t kept;
      kept           = '0;
      kept.window    = (d == 1) ? slot.upper_dir.window : slot.lower_dir.window;
      icmp_source[d] = icmp_protocol(slot.protocol) ? vfw_dir_decision_t'(kept) : '0;
    end
  end

  // Revalidation lookups, one direction at a time. An ICMP direction takes
  // its kept {type, code} as the source port, and as the destination port
  // the identifier of an echo key or zero.
  logic acl_upper;
  logic acl_fire;
  logic acl_answer_upper;

  assign acl_upper        = (acl_need_q & ~acl_sent_q) == 2'b10;
  assign acl_fire         = acl_valid && acl_ready;
  assign acl_answer_upper = acl_rsp.tag[0];

  always_comb begin
    acl_valid          = WALK && act_q == ACT_ACL && (acl_need_q & ~acl_sent_q) != '0;
    acl_req            = '0;
    acl_req.key        = direction_key(key, acl_upper);
    acl_req.generation = generation;
    acl_req.tag        = AclTagBits'(acl_upper);
    if (icmp_protocol(slot.protocol)) begin
      acl_req.key.src_port = acl_upper ? slot.upper_dir.window : slot.lower_dir.window;
      acl_req.key.dst_port = echo_key(slot.protocol, slot.lower_port) ? slot.upper_port : '0;
    end
  end

  // Orders and releases
  assign lock_valid    = act_q == ACT_LOCK && !flushing;
  assign release_valid = act_q == ACT_RELEASE;
  assign release_entry = entry_q;
  assign release_revalidated = delete_q && reason_q == DELETE_REVALIDATE;
  assign attach_valid  = WALK && act_q == ACT_ATTACH;

  always_comb begin
    lock_req      = '0;
    lock_req.key  = key;
    lock_req.walk = act_walk;
    lock_req.bank = act_bank_q;
    lock_req.row  = act_row_q;
    lock_req.way  = way_q;
  end

  // ==========================================================================
  // Action sequence
  // ==========================================================================

  logic bucket_done;

  assign bucket_done = act_q == ACT_PICK && mask_q == '0;
  assign walk_bucket_done = bucket_done && act_walk && act_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q      <= ACT_IDLE;
      mask_q     <= '0;
      acl_sent_q <= '0;
      acl_got_q  <= '0;
      retry_q    <= '0;
    end else begin
      unique case (act_q)
        ACT_IDLE: begin
          if (evict_take) begin
            act_q <= ACT_EVICT_READ;
          end else if (capture) begin
            act_q  <= ACT_PICK;
            mask_q <= candidates;
          end
        end

        // A revalidating walk looks a connection up before it locks the key,
        // so that frames of the key never wait for the ACL share
        ACT_PICK: begin
          if (mask_q == '0) begin
            act_q <= ACT_IDLE;
          end else begin
            act_q            <= (act_walk && revalidate) ? ACT_REVALIDATE : ACT_LOCK;
            mask_q[next_way] <= 1'b0;
          end
        end

        ACT_REVALIDATE: begin
          act_q      <= ACT_ACL;
          acl_sent_q <= '0;
          acl_got_q  <= '0;
        end

        // A flush cancels an operation that holds no lock yet
        ACT_LOCK: begin
          if (flushing) begin
            act_q  <= ACT_PICK;
            mask_q <= '0;
          end else if (lock_ready) begin
            act_q <= ACT_LOCK_WAIT;
          end
        end

        ACT_LOCK_WAIT: begin
          if (lock_rsp_valid) begin
            unique case (lock_rsp.result)
              LOCK_GRANTED: act_q <= ACT_READ;
              LOCK_ATTACH: begin
                if (!act_walk) begin
                  act_q <= ACT_PICK;
                  if (act_evict) mask_q <= '0;
                end else begin
                  act_q <= ACT_ATTACH;
                end
              end
              default: begin
                act_q   <= act_walk ? ACT_RETRY : ACT_PICK;
                retry_q <= '0;
                if (act_evict) mask_q <= '0;
              end
            endcase
          end
        end

        ACT_RETRY: begin
          if (flushing) begin
            act_q  <= ACT_PICK;
            mask_q <= '0;
          end else if (retry_q == RetryBits'(RETRY_CYCLES)) begin
            act_q <= ACT_LOCK;
          end else begin
            retry_q <= retry_q + 1'b1;
          end
        end

        ACT_READ: begin
          if (op_load) act_q <= ACT_READ_WAIT;
        end

        ACT_READ_WAIT: begin
          if (action_rsp) begin
            if (!confirmed) begin
              act_q <= ACT_RELEASE;
              if (act_evict) mask_q <= '0;
            end else begin
              act_q <= ACT_WRITE;
            end
          end
        end

        ACT_ACL: begin
          if (acl_fire) begin
            acl_sent_q[acl_upper] <= 1'b1;
          end
          if ((acl_need_q & ~acl_sent_q) == '0 || (acl_fire
              && (acl_need_q & ~acl_sent_q) == (acl_upper ? 2'b10 : 2'b01))) begin
            act_q <= ACT_ACL_WAIT;
          end
          if (acl_rsp_valid) acl_got_q[acl_answer_upper] <= 1'b1;
        end

        ACT_ACL_WAIT: begin
          if (acl_rsp_valid) acl_got_q[acl_answer_upper] <= 1'b1;
          if (acl_got_q == acl_need_q) act_q <= ACT_LOCK;
        end

        ACT_WRITE: begin
          if (op_load) act_q <= ACT_WRITE_WAIT;
        end

        ACT_WRITE_WAIT: begin
          if (action_rsp) act_q <= ACT_RELEASE;
        end

        ACT_ATTACH: begin
          if (attach_ready) act_q <= ACT_PICK;
        end

        ACT_RELEASE: begin
          if (release_ready) act_q <= ACT_PICK;
        end

        ACT_EVICT_READ: begin
          if (op_load) act_q <= ACT_EVICT_WAIT;
        end

        ACT_EVICT_WAIT: begin
          if (action_rsp) begin
            act_q  <= ACT_PICK;
            mask_q <= evict_candidates;
          end
        end

        default: act_q <= ACT_IDLE;
      endcase
    end
  end

  // Data of the action stage
  always_ff @(posedge clk) begin
    if (act_q == ACT_EVICT_WAIT && action_rsp) begin
      bucket_q <= op_rsp.ways;
    end
    if (evict_take) begin
      evict_way_q <= evict_req.way;
      evict_pair_q <= evict_req.pair;
      act_bank_q <= evict_req.bank;
      act_row_q <= evict_req.row;
      act_evict_q <= 1'b1;
      act_last_q <= 1'b0;
      evict_tag_q <= evict_req.tag;
    end else if (act_q == ACT_IDLE && capture) begin
      bucket_q    <= op_rsp.ways;
      act_bank_q  <= op_rsp.bank;
      act_row_q   <= op_rsp.row;
      act_evict_q <= 1'b0;
      act_last_q  <= capture_last;
    end
    if (act_q == ACT_PICK) begin
      way_q      <= next_way;
      attached_q <= 1'b0;
    end
    if (act_q == ACT_REVALIDATE) begin
      acl_need_q <= acl_dirs;
    end
    if (act_q == ACT_LOCK_WAIT && lock_rsp_valid) begin
      entry_q    <= lock_rsp.entry;
      attached_q <= lock_rsp.result == LOCK_ATTACH;
      acl_need_q <= acl_dirs;
      delete_q   <= 1'b0;
    end

    // The walk writes back the connection as the re-read found it, retagged
    // or revalidated, and a revalidate delete names it as it was. An
    // unconfirmed read leaves the first read, whose key the release still
    // names.
    if (act_q == ACT_READ_WAIT && action_rsp) begin
      delete_q <= 1'b0;
    end
    if (act_q == ACT_READ_WAIT && action_rsp && confirmed) begin
      if (!act_walk) begin
        delete_q <= 1'b1;
        reason_q <= act_evict ? DELETE_EVICT : idle_reason(again);
      end else if (!revalidate) begin
        bucket_q[way_q] <= SlotBits'(retagged);
      end else begin
        delete_q        <= denied;
        reason_q        <= DELETE_REVALIDATE;
        bucket_q[way_q] <= SlotBits'(denied ? again : revalidated);
      end
      if (again.ipv6) begin
        bucket_q[way_q|WayBits'(1)] <= SlotBits'(again_high);
      end
    end

    if (WALK && acl_rsp_valid && (act_q == ACT_ACL || act_q == ACT_ACL_WAIT)) begin
      verdict_q[acl_answer_upper].valid      <= 1'b1;
      verdict_q[acl_answer_upper].action     <= acl_rsp.hit ? acl_rsp.action : no_match[slot.zone];
      verdict_q[acl_answer_upper].mirror     <= acl_rsp.hit && acl_rsp.mirror;
      verdict_q[acl_answer_upper].rule_valid <= acl_rsp.hit;
      verdict_q[acl_answer_upper].rule       <= acl_rsp.hit ? acl_rsp.rule : '0;
      verdict_q[acl_answer_upper].generation <= generation;
      verdict_q[acl_answer_upper].spare      <= icmp_source[acl_answer_upper].spare;
    end
  end

  // Eviction answer, once every occupant has been handled. Any occupant that
  // could not be locked or confirmed fails the eviction, and the occupants
  // deleted before it stay deleted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_failed_q  <= 1'b0;
      evict_rsp_valid <= 1'b0;
    end else begin
      evict_rsp_valid <= bucket_done && act_evict;
      if (evict_take) begin
        evict_failed_q <= 1'b0;
      end else if (act_evict && ((act_q == ACT_LOCK_WAIT && lock_rsp_valid
                                    && lock_rsp.result != LOCK_GRANTED)
                                   || (act_q == ACT_READ_WAIT && action_rsp && !confirmed)
                                   || ((act_q == ACT_LOCK || act_q == ACT_RETRY) && flushing))) begin
        evict_failed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bucket_done && act_evict) begin
      evict_rsp.evicted <= !evict_failed_q;
      evict_rsp.tag     <= evict_tag_q;
    end
  end

  // Order to an attached entry
  always_comb begin
    attach                 = '0;
    attach.entry           = entry_q;
    attach.generation      = generation;
    attach.seen_rule_valid = slot.rule_valid;
    attach.seen_rule       = slot.rule;
    if (revalidate) begin
      attach.doom            = denied;
      attach.decisions_valid = 1'b1;
      attach.decisions[0]    = acl_need_q[0] ? verdict_q[0] : '0;
      attach.decisions[1]    = acl_need_q[1] ? verdict_q[1] : '0;
    end else begin
      attach.retire = first_retire;
    end
  end

  // Slot under way and its write-back
  assign slot_ways    = {bucket_q[way_q|WayBits'(1)], bucket_q[way_q]};
  assign write_done   = act_q == ACT_WRITE_WAIT && action_rsp;
  assign write_delete = delete_q;
  assign write_reason = reason_q;

  // Request and answer fields the action stage has no use for
  logic unused_fields;

  assign unused_fields = ^{op_rsp.op, op_rsp.ok, op_rsp.way, acl_rsp.generation, evict_req.ways};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  // Locked key and place, apart from the action datapath
  vfw_key_t                           locked_key_q;
  logic           [     BankBits-1:0] locked_bank_q;
  logic           [BucketRowBits-1:0] locked_row_q;
  logic           [      WayBits-1:0] locked_way_q;
  logic                               lock_granted_q;
  logic                               reread_sent_q;
  logic                               reread_same_q;
  vfw_slot_t                          reread_slot;
  vfw_slot_high_t                     reread_high;

  assign reread_slot = vfw_slot_t'(op_rsp.ways[locked_way_q]);
  assign reread_high = vfw_slot_high_t'(op_rsp.ways[locked_way_q|WayBits'(1)]);

  // A re-read counts only when it was sent after the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_key_q   <= '0;
      locked_bank_q  <= '0;
      locked_row_q   <= '0;
      locked_way_q   <= '0;
      lock_granted_q <= 1'b0;
      reread_sent_q  <= 1'b0;
      reread_same_q  <= 1'b0;
    end else begin
      if (lock_valid && lock_ready) begin
        locked_key_q   <= lock_req.key;
        locked_bank_q  <= lock_req.bank;
        locked_row_q   <= lock_req.row;
        locked_way_q   <= lock_req.way;
        lock_granted_q <= 1'b0;
        reread_sent_q  <= 1'b0;
        reread_same_q  <= 1'b0;
      end else if (release_valid && release_ready) begin
        lock_granted_q <= 1'b0;
        reread_sent_q  <= 1'b0;
        reread_same_q  <= 1'b0;
      end else begin
        if (lock_rsp_valid && lock_rsp.result == LOCK_GRANTED) lock_granted_q <= 1'b1;
        if (op_fire && op_req.op == BANK_READ && op_req.tag[SweepTagAction] && lock_granted_q) begin
          reread_sent_q <= 1'b1;
          reread_same_q <= 1'b0;
        end
        if (action_rsp && op_rsp.op == BANK_READ && reread_sent_q) begin
          reread_same_q <= op_rsp.bank == locked_bank_q && op_rsp.row == locked_row_q
              && reread_slot.valid && !reread_slot.second_half
              && slot_key(reread_slot, reread_high) == locked_key_q;
        end
      end
    end
  end

  // A write or delete lands only on the locked way, after a re-read under the
  // lock found the locked key there, and a write keeps that key
  a_write_locked_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire && op_req.op != BANK_READ |-> lock_granted_q && reread_same_q
      && op_req.bank == locked_bank_q && op_req.row == locked_row_q
      && op_req.way == locked_way_q
      && (op_req.op != BANK_WRITE || slot_key(
      vfw_slot_t'(op_req.data[0]), vfw_slot_high_t'(op_req.data[1])
  ) == locked_key_q))
  else $error("write or delete of a way other than the locked key's");

  // The walk leaves a connection that it has locked and re-read only when
  // that connection is already of the new generation, so every skipped
  // re-read is of a connection that is gone. Each slot it writes is of the
  // new generation.
  logic reread_present;

  assign reread_present = act_walk && act_q == ACT_READ_WAIT && action_rsp && reread_sent_q
      && op_rsp.bank == locked_bank_q && op_rsp.row == locked_row_q && reread_slot.valid
      && !reread_slot.second_half && slot_key(
      reread_slot, reread_high
  ) == locked_key_q;

  a_walk_skips_renewed_only :
  assert property (@(posedge clk) disable iff (!rst_n) reread_present && !of_generation(
      reread_slot, generation
  ) |=> act_q == ACT_WRITE)
  else $error("walk skipped a locked connection of an older generation");

  a_walk_writes_new_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      act_walk && op_fire && op_req.op == BANK_WRITE
      |-> of_generation(
      vfw_slot_t'(op_req.data[0]), generation
  ))
  else $error("walk wrote a slot or decision of an older generation");

  a_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid && !op_ready |=> op_valid && $stable(
      op_req
  ))
  else $error("table operation changed while waiting");

  // A flush withdraws a lock request that has not been taken
  a_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid && !lock_ready |=> flushing || (lock_valid && $stable(
      lock_req
  )))
  else $error("lock request changed while waiting");

  a_acl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_valid && !acl_ready |=> acl_valid && $stable(
      acl_req
  ))
  else $error("ACL request changed while waiting");

  a_attach_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_valid && !attach_ready |=> attach_valid && $stable(
      attach
  ))
  else $error("attach order changed while waiting");

  a_write_holds_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_fire && op_req.op != BANK_READ |-> act_q == ACT_WRITE_WAIT && !attached_q)
  else $error("slot written without a lock");

  a_age_deletes_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      action_op_want && act_q == ACT_WRITE |-> WALK || delete_q)
  else $error("aging stage wrote a slot back");

  a_lock_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) lock_rsp_valid |-> act_q == ACT_LOCK_WAIT)
  else $error("lock answer with no request");

  a_attach_walk_only :
  assert property (@(posedge clk) disable iff (!rst_n) attach_valid |-> act_walk)
  else $error("attach order outside the walk");

  a_evict_answered :
  assert property (@(posedge clk) disable iff (!rst_n) evict_take |-> ##[1:$] evict_rsp_valid)
  else $error("eviction not answered");

  a_evict_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict_valid && !evict_ready |=> evict_valid && $stable(
      evict_req
  ))
  else $error("eviction request changed while waiting");

`endif

endmodule
