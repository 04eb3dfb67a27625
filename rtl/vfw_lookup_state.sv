// ============================================================================
// vfw_lookup_state.sv : state stage of tracker entries
// ============================================================================

module vfw_lookup_state
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter  type         req_t        = vfw_lookup_req_t,
    parameter  type         cmd_t        = vfw_entry_cmd_t,
    parameter  type         decision_t   = vfw_lookup_decision_t,
    parameter  type         event_t      = vfw_event_t,
    parameter  type         eof_t        = vfw_eof_t,
    parameter  type         bank_req_t   = vfw_bank_req_t,
    parameter  type         insert_req_t = vfw_insert_req_t,
    localparam int unsigned Entries      = CFG.tracker_entries,
    localparam int unsigned EntryBits    = TrackerBits,
    localparam int unsigned BusyPoints   = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [TimestampBits-1:0] now,
    input logic                     flushing,
    input logic [        Ports-1:0] decision_room,

    // Match stage: every lookup writes its record, a resident hit is checked
    input logic                 match_valid,
    input req_t                 match_req,
    input logic                 match_check,
    input logic                 match_join,
    input logic [EntryBits-1:0] match_entry,

    // Operations waiting for the stage
    input  logic         resolve_valid,
    input  vfw_resolve_t resolve,
    output logic         resolve_take,

    input  logic            acl_valid,
    input  vfw_acl_result_t acl,
    output logic            acl_take,

    input  logic          inserted_valid,
    input  vfw_inserted_t inserted,
    output logic          inserted_take,

    input  logic                        pop_valid,
    input  logic        [EntryBits-1:0] pop_entry,
    input  vfw_handle_t                 pop_handle,
    input  logic                        pop_dropped,
    input  logic                        pop_doomed,
    input  vfw_reason_e                 pop_reason,
    input  logic                        pop_first_upper,
    input  logic                        pop_first_generation,
    input  logic                        pop_rule_valid,
    input  logic        [ RuleBits-1:0] pop_rule,
    output logic                        pop_take,

    input  logic                     writeback_valid,
    input  logic [    EntryBits-1:0] writeback_entry,
    input  logic [     BankBits-1:0] writeback_bank,
    input  logic [BucketRowBits-1:0] writeback_row,
    input  logic [      WayBits-1:0] writeback_way,
    output logic                     writeback_take,

    // End-of-frame reports and the decisions that left for egress
    input logic        [Ports-1:0] eof_valid,
    input eof_t        [Ports-1:0] eof,
    input logic        [Ports-1:0] released_valid,
    input vfw_handle_t [Ports-1:0] released_handle,

    // Entry changes and entries in the stage
    output cmd_t                                 cmd,
    output logic [BusyPoints-1:0]                busy_valid,
    output logic [BusyPoints-1:0][EntryBits-1:0] busy_entry,

    // Misses that can open a connection go to the ACL at once
    output logic                          open_valid,
    output logic          [EntryBits-1:0] open_entry,
    output vfw_acl_wait_t                 open_wait,

    // First frames for the ACL
    output logic acl_push,
    output vfw_acl_wait_t acl_push_wait,

    // Inserts
    input  logic             [1:0] insert_count,
    output logic                   insert_push,
    output insert_req_t            insert_push_req,
    output vfw_insert_info_t       insert_push_info,

    // Write-backs to the table
    output logic      op_valid,
    input  logic      op_ready,
    output bank_req_t op_req,

    output logic      decision_valid,
    output decision_t decision,

    output logic   event_valid,
    output event_t event_out
);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [HandleBits-1:0] handle_bits_t;

  // ==========================================================================
  // Per-frame status
  // ==========================================================================

  logic         set_pending;
  handle_bits_t set_pending_handle;
  logic         set_pending_noop;
  logic         apply_valid;
  vfw_apply_t   apply_head;
  logic         apply_take;
  handle_bits_t status_handle;
  logic         eof_in;
  logic         eof_error;

  vfw_lookup_frames #(
      .CFG  (CFG),
      .eof_t(eof_t)
  ) u_frames (
      .clk               (clk),
      .rst_n             (rst_n),
      .eof_valid         (eof_valid),
      .eof               (eof),
      .released_valid    (released_valid),
      .released_handle   (released_handle),
      .decided           (decision_valid),
      .decided_handle    (decision.decision.handle),
      .join_valid        (match_valid && match_join),
      .join_handle       (match_req.handle),
      .join_entry        (match_entry),
      .set_pending       (set_pending),
      .set_pending_handle(set_pending_handle),
      .set_pending_noop  (set_pending_noop),
      .query_handle      (status_handle),
      .query_eof         (eof_in),
      .query_error       (eof_error),
      .apply_valid       (apply_valid),
      .apply_head        (apply_head),
      .apply_take        (apply_take)
  );

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  localparam int unsigned InsertDepth = 2;

  typedef vfw_state_req_t op_t;

  logic op_room;
  logic insert_room;
  logic resolve_open_take;
  logic step_resolve;
  logic step_inserted;
  logic step_acl;
  logic check_now;
  op_t  pick;
  logic pick_valid;

  assign check_now = match_valid && match_check;

  vfw_lookup_arbiter #(
      .CFG(CFG)
  ) u_arbiter (
      .clk                 (clk),
      .rst_n               (rst_n),
      .check_valid         (check_now),
      .check_entry         (match_entry),
      .check_handle        (match_req.handle),
      .check_rec           (match_req.rec),
      .apply_valid         (apply_valid),
      .apply_head          (apply_head),
      .apply_take          (apply_take),
      .pop_valid           (pop_valid),
      .pop_entry           (pop_entry),
      .pop_handle          (pop_handle),
      .pop_dropped         (pop_dropped),
      .pop_doomed          (pop_doomed),
      .pop_reason          (pop_reason),
      .pop_first_upper     (pop_first_upper),
      .pop_first_generation(pop_first_generation),
      .pop_rule_valid      (pop_rule_valid),
      .pop_rule            (pop_rule),
      .pop_take            (pop_take),
      .resolve_valid       (resolve_valid),
      .resolve             (resolve),
      .resolve_open_take   (resolve_open_take),
      .inserted_valid      (inserted_valid),
      .inserted            (inserted),

      .acl_valid(acl_valid),
      .acl      (acl),

      .insert_room    (insert_room),
      .writeback_valid(writeback_valid),
      .writeback_entry(writeback_entry),
      .writeback_bank (writeback_bank),
      .writeback_row  (writeback_row),
      .writeback_way  (writeback_way),
      .writeback_take (writeback_take),
      .op_room        (op_room),
      .flushing       (flushing),
      .decision_room  (decision_room),
      .step_resolve   (step_resolve),
      .step_inserted  (step_inserted),
      .step_acl       (step_acl),
      .open_valid     (open_valid),
      .open_entry     (open_entry),
      .open_wait      (open_wait),
      .pick_valid     (pick_valid),
      .pick           (pick)
  );

  // ==========================================================================
  // Read stage: record and state copy
  // ==========================================================================

  logic read_valid_q;
  op_t  read_op_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      read_op_q <= pick;
    end
  end

  logic           record_read;
  vfw_frame_rec_t rec_rdata;

  assign record_read = pick_valid && pick.kind != OP_CHECK && pick.kind != OP_WRITEBACK;

  typedef vfw_entry_copy_t copy_t;

  copy_t  copy_rdata;
  logic   copy_write;
  entry_t copy_waddr;
  copy_t  copy_wdata;

  vfw_ram_1r1w #(
      .WIDTH($bits(vfw_frame_rec_t)),
      .DEPTH(Handles)
  ) u_records (
      .clk  (clk),
      .read (record_read),
      .raddr(handle_bits_t'(pick.handle)),
      .rdata(rec_rdata),
      .write(match_valid),
      .waddr(handle_bits_t'(match_req.handle)),
      .wdata(match_req.rec)
  );

  vfw_ram_1r1w #(
      .WIDTH($bits(copy_t)),
      .DEPTH(Entries)
  ) u_copies (
      .clk  (clk),
      .read (pick_valid && pick.has_entry),
      .raddr(pick.entry),
      .rdata(copy_rdata),
      .write(copy_write),
      .waddr(copy_waddr),
      .wdata(copy_wdata)
  );

  // ==========================================================================
  // Step stage
  // ==========================================================================

  // The copy written in the previous cycle was read stale by the operation
  // now here, so it is forwarded.
  logic           forward_valid_q;
  entry_t         forward_entry_q;
  copy_t          forward_slot_q;

  op_t            op;
  vfw_frame_rec_t rec;
  copy_t          current;
  handle_bits_t   handle;

  // The queue heads of the operation's own kind are taken here
  always_comb begin
    op          = read_op_q;
    op.resolve  = resolve;
    op.acl      = acl;
    op.inserted = inserted;
  end

  assign step_resolve  = read_valid_q && read_op_q.kind == OP_RESOLVE;
  assign step_inserted = read_valid_q && read_op_q.kind == OP_INSERTED;
  assign step_acl      = read_valid_q && read_op_q.kind == OP_ACL;
  assign resolve_take  = resolve_open_take || step_resolve;
  assign inserted_take = step_inserted;
  assign acl_take      = step_acl;
  assign rec           = (op.kind == OP_CHECK) ? op.rec : rec_rdata;
  assign handle        = handle_bits_t'(op.handle);
  assign status_handle = handle;

  always_comb begin
    current = (forward_valid_q && forward_entry_q == op.entry) ? forward_slot_q : copy_rdata;

  end

  // One step serves every operation: the state it starts from depends on
  // the operation
  logic           fresh;
  logic           step_valid;
  vfw_slot_t      base;
  vfw_tcp_state_t step_in;
  logic           step_accept;
  logic           step_reopen;
  vfw_tcp_state_t step_next;

  always_comb begin
    fresh = (op.kind == OP_RESOLVE && !op.resolve.hit)
        || (op.kind == OP_POP && op.pop_dropped && !op.pop_doomed)
        || op.kind == OP_ACL;
    base = (op.kind == OP_RESOLVE) ? op.resolve.slot : current.slot;
    step_in = fresh ? '0 : slot_state(base);
    step_valid = read_valid_q && (op.kind inside {OP_CHECK, OP_POP, OP_RESOLVE}
        || (op.kind == OP_ACL && op.has_entry)
        || (op.kind == OP_APPLY && !op.apply_error && !op.apply_noop));
  end

  vfw_tcp_step #(
      .prep_t (vfw_tcp_prep_t),
      .state_t(vfw_tcp_state_t)
  ) u_step (
      .seg_valid(step_valid),
      .seg      (rec.seg),
      .state    (step_in),
      .accept   (step_accept),
      .reopen   (step_reopen),
      .next     (step_next)
  );

  // ==========================================================================
  // Outcome
  // ==========================================================================

  decision_t   verdict;
  logic        verdict_valid;
  cmd_t        change;
  logic        write_copy;
  copy_t       copy_next;
  logic        originator;
  logic        doom;
  logic        pending_now;
  logic        pending_noop;
  logic        to_acl;
  logic        acl_existing;
  logic        insert_now;
  logic        writeback_now;
  logic        deny_event;
  logic        create_event;


  // ACL answer as an action, with the zone no-match action on a miss
  logic        acl_allow;
  vfw_action_e acl_action;

  always_comb begin
    acl_action = op.acl.rsp.hit ? op.acl.rsp.action : rec.no_match;
    acl_allow  = acl_action != ACT_DROP;
  end

  // Decision of the frame's own direction in a decision entry, and the one an
  // ACL answer gives
  logic              slot_present;
  vfw_dir_decision_t direction;
  vfw_dir_decision_t acl_direction;

  always_comb begin
    slot_present             = (op.kind == OP_RESOLVE) ? op.resolve.hit : current.slot.valid;
    direction                = vfw_dir_decision_t'(rec.seg.upper ? base.upper_dir : base.lower_dir);
    acl_direction            = '0;
    acl_direction.valid      = 1'b1;
    acl_direction.action     = acl_action;
    acl_direction.mirror     = op.acl.rsp.hit && op.acl.rsp.mirror;
    acl_direction.rule_valid = op.acl.rsp.hit;
    acl_direction.rule       = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
    acl_direction.generation = rec.generation;
  end


  // New connection slot from the frame key, the ACL answer and the initial
  // state that the first frame's check left in the copy
  vfw_slot_t      new_slot;
  vfw_slot_high_t new_high;

  always_comb begin
    logic [  AddrBits-1:0] lower_addr;
    logic [  AddrBits-1:0] upper_addr;
    logic [L4PortBits-1:0] lower_port;
    logic [L4PortBits-1:0] upper_port;
    lower_addr = op.acl.upper ? op.acl.acl_key.ternary.dst_addr : op.acl.acl_key.ternary.src_addr;
    upper_addr = op.acl.upper ? op.acl.acl_key.ternary.src_addr : op.acl.acl_key.ternary.dst_addr;
    lower_port = op.acl.upper ? op.acl.acl_key.dst_port : op.acl.acl_key.src_port;
    upper_port = op.acl.upper ? op.acl.acl_key.src_port : op.acl.acl_key.dst_port;

    new_slot = with_state('0, step_next);
    new_slot.valid = 1'b1;
    new_slot.decision_entry = 1'b0;
    new_slot.ipv6 = op.acl.acl_key.ternary.flags[AclFlagIpv6];
    new_slot.second_half = 1'b0;
    new_slot.zone = op.acl.acl_key.ternary.zone;
    new_slot.protocol = op.acl.acl_key.ternary.protocol;
    new_slot.generation = rec.generation;
    new_slot.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
    new_slot.rule_valid = op.acl.rsp.hit;
    new_slot.action = acl_action;
    new_slot.mirror = op.acl.rsp.hit && op.acl.rsp.mirror;
    new_slot.last_seen = now;
    new_slot.lower_addr = lower_addr[31:0];
    new_slot.upper_addr = upper_addr[31:0];
    new_slot.lower_port = lower_port;
    new_slot.upper_port = upper_port;
    if (rec.stateless) begin
      new_slot.decision_entry = 1'b1;
      new_slot.state          = '0;
      new_slot.orig_upper     = op.acl.upper;
      new_slot.spare          = '0;
      new_slot.lower_dir      = op.acl.upper ? '0 : vfw_dir_state_t'(acl_direction);
      new_slot.upper_dir      = op.acl.upper ? vfw_dir_state_t'(acl_direction) : '0;
    end

    new_high = '0;
    new_high.valid = 1'b1;
    new_high.ipv6 = 1'b1;
    new_high.second_half = 1'b1;
    new_high.lower_high = lower_addr[AddrBits-1:32];
    new_high.upper_high = upper_addr[AddrBits-1:32];
  end

  // Decision of the first frame once its insert has a way
  vfw_slot_t inserted_slot;
  vfw_slot_high_t inserted_high;

  assign inserted_slot = vfw_slot_t'(op.inserted.data[0]);
  assign inserted_high = vfw_slot_high_t'(op.inserted.data[1]);

  always_comb begin
    vfw_slot_t checked;
    verdict           = '0;
    verdict_valid     = 1'b0;
    change            = '0;
    change.valid      = read_valid_q && op.has_entry;
    change.entry      = op.entry;
    write_copy        = 1'b0;
    copy_next         = current;
    pending_now       = 1'b0;
    pending_noop      = 1'b0;
    to_acl            = 1'b0;
    acl_existing      = 1'b0;
    insert_now        = 1'b0;
    writeback_now     = 1'b0;
    deny_event        = 1'b0;
    create_event      = 1'b0;
    doom              = 1'b0;
    originator        = rec.seg.upper == base.orig_upper;
    checked           = with_state(base, step_next);
    checked.last_seen = now;

    if (read_valid_q) begin
      unique case (op.kind)
        OP_CHECK, OP_POP, OP_RESOLVE: begin
          change.pop = op.kind == OP_POP;
          if (op.kind == OP_RESOLVE && op.resolve.hit) begin
            change.set_phase    = 1'b1;
            change.phase        = PHASE_RESIDENT;
            change.set_location = 1'b1;
            change.bank         = op.resolve.bank;
            change.row          = op.resolve.row;
            change.way          = op.resolve.way;
            change.resolved_hit = 1'b1;
            change.clean        = 1'b1;
            write_copy          = 1'b1;
            copy_next           = '0;
            copy_next.bank      = op.resolve.bank;
            copy_next.row       = op.resolve.row;
            copy_next.way       = op.resolve.way;
            copy_next.slot      = op.resolve.slot;
          end
          if ((op.kind == OP_POP && (op.pop_doomed || flushing))
              || (op.kind == OP_RESOLVE && flushing)) begin
            // The entry is doomed by a delete or a flush, and the frame
            // is not looked up
            verdict_valid = 1'b1;
            verdict       = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            change.done   = 1'b1;
            if (op.kind == OP_RESOLVE) begin
              change.set_phase   = 1'b1;
              change.phase       = PHASE_DROPPED;
              change.drop_reason = DROP_NOT_READY;
            end
          end else if (rec.stateless && !fresh) begin
            // Decision entry: the frame's direction takes its decision, or
            // is looked up in the ACL through the entry while later frames
            // of the key wait
            if (slot_present && direction.valid) begin
              verdict_valid = 1'b1;
              verdict = entry_decision(op.handle, rec, direction);
              change.done = 1'b1;
            end else begin
              change.set_phase        = 1'b1;
              change.phase            = PHASE_ACL;
              change.set_first        = 1'b1;
              change.first            = op.handle;
              change.first_upper      = rec.seg.upper;
              change.first_generation = rec.generation;
              to_acl                  = 1'b1;
              acl_existing            = 1'b1;
            end
          end else if (fresh) begin
            // A first frame: only a frame the tracker accepts with no
            // connection opens one, and its ACL lookup starts now.
            if (op.kind == OP_POP && op.pop_dropped && op.pop_reason != DROP_TCP_NO_CONN
                && rec.seg.upper == op.pop_first_upper
                && rec.generation == op.pop_first_generation) begin
              // Same direction and generation: the first frame's outcome
              verdict_valid = 1'b1;
              verdict = drop_decision(op.handle, rec, op.pop_reason,
                                      op.pop_rule_valid ? SRC_RULE : SRC_DEFAULT);
              verdict.decision.rule_valid = op.pop_rule_valid;
              verdict.decision.rule = op.pop_rule;
              change.done = 1'b1;
            end else if (step_accept || rec.stateless) begin
              write_copy              = 1'b1;
              copy_next               = '0;
              copy_next.slot          = with_state('0, step_next);
              change.set_phase        = 1'b1;
              change.phase            = PHASE_ACL;
              change.set_first        = 1'b1;
              change.first            = op.handle;
              change.first_upper      = rec.seg.upper;
              change.first_generation = rec.generation;
              to_acl                  = 1'b1;
            end else begin
              verdict_valid      = 1'b1;
              verdict            = drop_decision(op.handle, rec, DROP_TCP_NO_CONN, SRC_CONN);
              change.done        = 1'b1;
              change.set_phase   = 1'b1;
              change.phase       = PHASE_DROPPED;
              change.drop_reason = DROP_TCP_NO_CONN;
            end
          end else if (step_accept && step_reopen && op.kind != OP_RESOLVE) begin
            // A SYN that reopens a closed connection is looked up in the ACL
            // as a miss is, and later frames of the key wait for it
            change.set_phase        = 1'b1;
            change.phase            = PHASE_ACL;
            change.set_first        = 1'b1;
            change.first            = op.handle;
            change.first_upper      = rec.seg.upper;
            change.first_generation = rec.generation;
            to_acl                  = 1'b1;
            acl_existing            = 1'b1;
          end else begin
            // Check against the connection, and apply at once when the
            // last beat is already in
            verdict_valid = 1'b1;
            if (step_accept) begin
              verdict = connection_decision(op.handle, rec, base, SRC_CONN);
              if (eof_in) begin
                change.done = 1'b1;
                if (!eof_error && checked != base) begin
                  write_copy     = 1'b1;
                  copy_next.slot = checked;
                  change.changed = 1'b1;
                  change.clean   = 1'b0;
                end
                // A provisional connection is kept by the first originator
                // frame that ends clean, and deleted when the last one in
                // flight ends in error
                if (copy_next.provisional && originator) begin
                  write_copy = 1'b1;
                  if (!eof_error) begin
                    copy_next.provisional = 1'b0;
                    create_event          = 1'b1;
                  end else if (copy_next.originators == '0) begin
                    doom = 1'b1;
                  end
                end
              end else begin
                pending_now = 1'b1;
                if (copy_next.provisional && originator) begin
                  write_copy            = 1'b1;
                  copy_next.originators = copy_next.originators + 1'b1;
                end
              end
            end else begin
              // The drop still names the connection's rule
              verdict                 = connection_decision(op.handle, rec, base, SRC_CONN);
              verdict.decision.action = ACT_DROP;
              verdict.decision.reason = DROP_TCP_INVALID;
              verdict.decision.mirror = 1'b0;
              change.done             = 1'b1;
            end
          end
        end

        OP_ACL: begin
          if (!op.has_entry) begin
            // Uncached frame, decided by the ACL alone
            verdict_valid = 1'b1;
            if (acl_allow) begin
              verdict.tag_generation = rec.generation;
              verdict.decision.handle = op.handle;
              verdict.decision.action = acl_action;
              verdict.decision.mirror     = (op.acl.rsp.hit && op.acl.rsp.mirror || rec.zone_mirror)
                  && acl_action == ACT_FORWARD;
              verdict.decision.source = op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT;
              verdict.decision.zone = rec.zone;
              verdict.decision.rule_valid = op.acl.rsp.hit;
              verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
              verdict.decision.generation = rec.generation;
            end else begin
              verdict = drop_decision(op.handle, rec, DROP_ACL_DENY,
                                      op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT);
              verdict.decision.rule_valid = op.acl.rsp.hit;
              verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
              deny_event = 1'b1;
            end
          end else if (flushing) begin
            verdict_valid      = 1'b1;
            verdict            = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            change.done        = 1'b1;
            change.set_phase   = 1'b1;
            change.phase       = PHASE_DROPPED;
            change.drop_reason = DROP_NOT_READY;
          end else if (!rec.stateless && op.acl.existing) begin
            // A reopening SYN: an allow restarts the connection in its slot
            // with the new rule, a deny leaves it as it was
            verdict_valid    = 1'b1;
            change.set_phase = 1'b1;
            change.phase     = PHASE_RESIDENT;
            if (acl_allow) begin
              write_copy = 1'b1;
              copy_next.slot = with_state(current.slot, step_next);
              copy_next.slot.generation = rec.generation;
              copy_next.slot.rule = new_slot.rule;
              copy_next.slot.rule_valid = new_slot.rule_valid;
              copy_next.slot.action = new_slot.action;
              copy_next.slot.mirror = new_slot.mirror;
              copy_next.slot.last_seen = now;
              change.changed = 1'b1;
              verdict = connection_decision(op.handle, rec, copy_next.slot,
                                            new_slot.rule_valid ? SRC_RULE : SRC_DEFAULT);
              // Provisional again, as a new connection is
              copy_next.provisional = 1'b1;
              if (eof_in) begin
                change.done = 1'b1;
                if (!eof_error) begin
                  copy_next.provisional = 1'b0;
                  create_event          = 1'b1;
                end else begin
                  doom = 1'b1;
                end
              end else begin
                pending_now           = 1'b1;
                pending_noop          = 1'b1;
                copy_next.originators = 1;
              end
            end else begin
              verdict = drop_decision(op.handle, rec, DROP_ACL_DENY,
                                      op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT);
              verdict.decision.rule_valid = op.acl.rsp.hit;
              verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
              deny_event = 1'b1;
              change.done = 1'b1;
            end
          end else if (rec.stateless && op.acl.existing) begin
            // A direction of an existing decision entry: an allow is kept in
            // the entry, a deny is looked up again next time
            verdict_valid = 1'b1;
            change.done = 1'b1;
            change.set_phase = 1'b1;
            change.phase = PHASE_RESIDENT;
            if (acl_allow) begin
              verdict = entry_decision(op.handle, rec, acl_direction);
              write_copy = 1'b1;
              copy_next.slot.last_seen = now;
              if (op.acl.upper) begin
                copy_next.slot.upper_dir = vfw_dir_state_t'(acl_direction);
              end else begin
                copy_next.slot.lower_dir = vfw_dir_state_t'(acl_direction);
              end
              change.changed = 1'b1;
            end else begin
              verdict = drop_decision(op.handle, rec, DROP_ACL_DENY,
                                      op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT);
              verdict.decision.rule_valid = op.acl.rsp.hit;
              verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
              deny_event = 1'b1;
            end
          end else if (acl_allow) begin
            // Admission admits every allowed flow until the token buckets and
            // the random policy are built
            insert_now = 1'b1;
          end else begin
            verdict_valid = 1'b1;
            verdict = drop_decision(op.handle, rec, DROP_ACL_DENY,
                                    op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT);
            verdict.decision.rule_valid = op.acl.rsp.hit;
            verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
            deny_event = 1'b1;
            change.done = 1'b1;
            change.set_phase = 1'b1;
            change.phase = PHASE_DROPPED;
            change.drop_reason = DROP_ACL_DENY;
            change.drop_rule_valid = op.acl.rsp.hit;
            change.drop_rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
          end
        end

        OP_INSERTED: begin
          verdict_valid = 1'b1;
          if (op.inserted.written) begin
            verdict = connection_decision(op.handle, rec, inserted_slot,
                                          inserted_slot.rule_valid ? SRC_RULE : SRC_DEFAULT);
            change.set_phase = 1'b1;
            change.phase = PHASE_RESIDENT;
            change.set_location = 1'b1;
            change.bank = op.inserted.bank;
            change.row = op.inserted.row;
            change.way = op.inserted.way;
            change.resolved_hit = 1'b1;
            change.clean = 1'b1;
            write_copy = 1'b1;
            copy_next = '0;
            copy_next.provisional = 1'b1;
            copy_next.bank = op.inserted.bank;
            copy_next.row = op.inserted.row;
            copy_next.way = op.inserted.way;
            copy_next.lower_high = inserted_high.lower_high;
            copy_next.upper_high = inserted_high.upper_high;
            copy_next.slot = inserted_slot;
            // The insert already wrote the first frame's state, so its last
            // beat only settles the provisional flag. A decision entry is
            // never provisional.
            if (rec.stateless) begin
              verdict = entry_decision(
                op.handle,
                rec,
                vfw_dir_decision_t'(
                  rec.seg.upper ? inserted_slot.upper_dir : inserted_slot.lower_dir)
              );
              change.done = 1'b1;
              copy_next.provisional = 1'b0;
              create_event = 1'b1;
            end else if (eof_in) begin
              change.done = 1'b1;
              if (!eof_error) begin
                copy_next.provisional = 1'b0;
                create_event          = 1'b1;
              end else begin
                doom = 1'b1;
              end
            end else begin
              pending_now           = 1'b1;
              pending_noop          = 1'b1;
              copy_next.originators = 1;
            end
          end else if (op.inserted.cancelled) begin
            verdict            = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            change.done        = 1'b1;
            change.set_phase   = 1'b1;
            change.phase       = PHASE_DROPPED;
            change.drop_reason = DROP_NOT_READY;
          end else begin
            verdict = drop_decision(op.handle, rec, DROP_TABLE_FULL,
                                    inserted_slot.rule_valid ? SRC_RULE : SRC_DEFAULT);
            verdict.decision.rule_valid = inserted_slot.rule_valid;
            verdict.decision.rule = inserted_slot.rule;
            change.done = 1'b1;
            change.drop_rule_valid = inserted_slot.rule_valid;
            change.drop_rule = inserted_slot.rule;
            change.set_phase = 1'b1;
            change.phase = PHASE_DROPPED;
            change.drop_reason = DROP_TABLE_FULL;
          end
        end

        OP_APPLY: begin
          change.done = 1'b1;
          if (!current.doomed) begin
            if (!op.apply_error && !op.apply_noop && step_accept && checked != base) begin
              write_copy     = 1'b1;
              copy_next.slot = checked;
              change.changed = 1'b1;
            end
            if (current.provisional && originator) begin
              write_copy            = 1'b1;
              copy_next.originators = current.originators - 1'b1;
              if (!op.apply_error) begin
                copy_next.provisional = 1'b0;
                create_event          = 1'b1;
              end else if (current.originators == InflightBits'(1)) begin
                doom = 1'b1;
              end
            end
          end
        end

        OP_WRITEBACK: begin
          writeback_now    = 1'b1;
          change.writeback = 1'b1;
        end

        default: begin
        end
      endcase

      // Deleting a provisional slot: the frames still to come on the entry
      // are dropped as not ready until the delete is acknowledged
      if (doom) begin
        write_copy         = 1'b1;
        copy_next.doomed   = 1'b1;
        change.set_phase   = 1'b1;
        change.phase       = PHASE_DOOMED;
        change.drop_reason = DROP_NOT_READY;
        change.writeback   = 1'b1;
        change.clean       = 1'b1;
        change.changed     = 1'b0;
      end
    end
  end

  assign copy_write         = write_copy;
  assign copy_waddr         = op.entry;
  assign copy_wdata         = copy_next;

  assign set_pending        = pending_now;
  assign set_pending_handle = handle;
  assign set_pending_noop   = pending_noop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= write_copy;
    end
  end

  always_ff @(posedge clk) begin
    forward_entry_q <= op.entry;
    forward_slot_q  <= copy_next;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd            <= '0;
      decision_valid <= 1'b0;
      event_valid    <= 1'b0;
      acl_push       <= 1'b0;
      insert_push    <= 1'b0;
    end else begin
      cmd            <= change;
      decision_valid <= verdict_valid;
      event_valid    <= deny_event || create_event;
      acl_push       <= to_acl;
      insert_push    <= insert_now;
    end
  end

  always_ff @(posedge clk) begin
    decision                   <= verdict;
    acl_push_wait.handle       <= op.handle;
    acl_push_wait.has_entry    <= 1'b1;
    acl_push_wait.existing     <= acl_existing;
    acl_push_wait.entry        <= op.entry;

    insert_push_req            <= '0;
    insert_push_req.bank       <= rec.bank1;
    insert_push_req.row        <= rec.row1;
    insert_push_req.other_bank <= rec.bank2;
    insert_push_req.other_row  <= rec.row2;
    insert_push_req.pair       <= new_slot.ipv6;
    insert_push_req.data[0]    <= new_slot;
    insert_push_req.data[1]    <= new_slot.ipv6 ? SlotBits'(new_high) : '0;
    insert_push_req.tag        <= BankTagBits'(op.entry);
    insert_push_info.handle    <= op.handle;
    insert_push_info.entry     <= op.entry;
    insert_push_info.cancelled <= 1'b0;
    insert_push_info.data[0]   <= new_slot;
    insert_push_info.data[1]   <= new_slot.ipv6 ? SlotBits'(new_high) : '0;

    event_out                  <= '0;
    if (create_event) begin
      event_out.kind <= EVENT_CREATE;
      event_out.zone <= copy_next.slot.zone;
      event_out.protocol <= copy_next.slot.protocol;
      event_out.ipv6 <= copy_next.slot.ipv6;
      event_out.port <= op.handle.port;
      event_out.rule <= copy_next.slot.rule;
      event_out.generation <= copy_next.slot.generation;
      event_out.lower_addr <= mapped(
          copy_next.slot.ipv6, copy_next.slot.lower_addr, copy_next.lower_high
      );
      event_out.upper_addr <= mapped(
          copy_next.slot.ipv6, copy_next.slot.upper_addr, copy_next.upper_high
      );
      event_out.lower_port <= copy_next.slot.lower_port;
      event_out.upper_port <= copy_next.slot.upper_port;
    end else begin
      event_out.kind       <= EVENT_DENY;
      event_out.zone       <= new_slot.zone;
      event_out.protocol   <= new_slot.protocol;
      event_out.ipv6       <= new_slot.ipv6;
      event_out.port       <= op.handle.port;
      event_out.rule       <= new_slot.rule;
      event_out.generation <= rec.generation;
      event_out.lower_addr <= mapped(new_slot.ipv6, new_slot.lower_addr, new_high.lower_high);
      event_out.upper_addr <= mapped(new_slot.ipv6, new_slot.upper_addr, new_high.upper_high);
      event_out.lower_port <= new_slot.lower_port;
      event_out.upper_port <= new_slot.upper_port;
    end
  end

  // Write-backs and deletes wait for the table's other port. Write-backs
  // leave two places free, one for each delete that the stage can start
  // before the queue drains.
  localparam int unsigned OpDepth = 4;
  localparam int unsigned WritebackPlaces = 2;
  localparam int unsigned OpCountBits = $clog2(OpDepth + 1);

  logic                        writeback_push_q;
  bank_req_t                   writeback_req_q;
  logic      [OpCountBits-1:0] op_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_push_q <= 1'b0;
    end else begin
      writeback_push_q <= writeback_now || doom;
    end
  end

  always_ff @(posedge clk) begin
    writeback_req_q     <= '0;
    writeback_req_q.tag <= BankTagBits'(op.entry);
    if (doom) begin
      writeback_req_q.op   <= BANK_DELETE;
      writeback_req_q.bank <= copy_next.bank;
      writeback_req_q.row  <= copy_next.row;
      writeback_req_q.way  <= copy_next.way;
      writeback_req_q.pair <= copy_next.slot.ipv6;
    end else begin
      writeback_req_q.op      <= BANK_WRITE;
      writeback_req_q.bank    <= op.bank;
      writeback_req_q.row     <= op.row;
      writeback_req_q.way     <= op.way;
      writeback_req_q.data[0] <= current.slot;
    end
  end

  vfw_lookup_fifo #(
      .DEPTH (OpDepth),
      .WRITES(1),
      .data_t(bank_req_t)
  ) u_ops (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (writeback_push_q),
      .push_data(writeback_req_q),
      .pop      (op_valid && op_ready),
      .out_valid(op_valid),
      .out_data (op_req),
      .count    (op_count)
  );

  // Room is worked out a cycle ahead, from the queue, the push on its way,
  // the operation in the step stage and the one just picked, and ignores the
  // queue's pops. It is conservative and keeps the stage's operation out of
  // the arbiter's path.
  logic insert_room_q;
  logic op_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_room_q <= 1'b1;
      op_room_q     <= 1'b1;
    end else begin
      insert_room_q <= 32'(insert_count) + 32'(insert_push) + 32'(insert_now)
          + 32'(pick_valid && pick.kind == OP_ACL) < InsertDepth;
      op_room_q <= 32'(op_count) + 32'(writeback_push_q) + 32'(writeback_now || doom)
          + 32'(pick_valid && pick.kind == OP_WRITEBACK) < WritebackPlaces;
    end
  end

  assign insert_room   = insert_room_q;
  assign op_room       = op_room_q;

  assign busy_valid[0] = read_valid_q && op.has_entry;
  assign busy_entry[0] = op.entry;
  assign busy_valid[1] = writeback_push_q;
  assign busy_entry[1] = entry_t'(writeback_req_q.tag);

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // A checked lookup brings its record, and the rest of the request is used
  // by the tracker and the queues. The second way of an insert only feeds the
  // create event's upper address bits.
  logic unused_fields;

  assign unused_fields = ^{ match_req.key, match_req.acl_key, match_req.upper, 
                           inserted_high.valid, inserted_high.decision_entry, inserted_high.ipv6,
                           inserted_high.second_half, inserted_high.spare};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_record_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_read && match_valid |-> pick.handle != match_req.handle)
  else $error("state: frame record read in the cycle it is written");

`endif

endmodule
