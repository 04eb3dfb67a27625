// ============================================================================
// vfw_lookup_outcome.sv : decision and entry change of a state-stage operation
// ============================================================================

module vfw_lookup_outcome
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter type op_t       = vfw_state_req_t,
    parameter type copy_t     = vfw_entry_copy_t,
    parameter type cmd_t      = vfw_entry_cmd_t,
    parameter type decision_t = vfw_lookup_decision_t
) (
    input logic clk,
    input logic rst_n,

    // Operation in the step stage, its record, its entry's state copy and
    // the state the step started from
    input logic                                valid,
    input op_t                                 op,
    input vfw_frame_rec_t                      rec,
    input copy_t                               current,
    input vfw_slot_t                           base,
    input logic                                fresh,
    input logic                                step_accept,
    input logic                                step_reopen,
    input vfw_tcp_state_t                      step_next,
    input logic                                eof_in,
    input logic                                eof_error,
    input logic                                flushing,
    input logic            [TimestampBits-1:0] now,
    input logic                                admitted,
    input vfw_attach_cmd_t                     attach,
    input logic                                reopen_held,
    input vfw_reopen_t                         reopen_answer,

    output logic      verdict_valid,
    output decision_t verdict,
    output cmd_t      change,
    output logic      write_copy,
    output copy_t     copy_next,
    output logic      pending_now,
    output logic      pending_noop,
    output logic      to_acl,
    output logic      acl_existing,
    output logic      insert_now,
    output logic      admission_ask,
    output logic      writeback_now,
    output logic      deny_event,
    output logic      create_event,
    output logic      delete_event,
    output logic      doom,
    output logic      attach_taken,
    output logic      reopen_hold,

    // New slot and its second way, for the insert and the events the stage
    // sends
    output vfw_slot_t      new_slot,
    output vfw_slot_high_t new_high
);

  // Sweeper order applied to the copy
  logic      attach_doom;
  logic      attach_write;
  vfw_slot_t attach_slot;

  vfw_sweeper_attach u_attach (
      .slot  (current.slot),
      .attach(attach),
      .doom  (attach_doom),
      .write (attach_write),
      .next  (attach_slot)
  );

  assign attach_taken = valid && op.kind == OP_ATTACH && !current.doomed && attach_write;

  logic originator;
  logic acl_allow;
  copy_t copy_planned;


  // ACL answer as an action, with the zone no-match action on a miss
  vfw_action_e acl_action;

  always_comb begin
    acl_action = op.acl.rsp.hit ? op.acl.rsp.action : rec.no_match;
    acl_allow  = acl_action != ACT_DROP;
  end

  // Decision of the frame's own direction in a decision entry, and the one an
  // ACL answer gives
  logic              slot_present;
  logic              icmp;
  logic              reply;
  vfw_dir_decision_t direction;
  vfw_dir_decision_t acl_direction;

  always_comb begin
    icmp                     = icmp_protocol(op.acl.acl_key.ternary.protocol);
    reply                    = echo_reply(op.acl.acl_key.ternary.protocol,
                                          op.acl.acl_key.src_port,
                                          op.acl.acl_key.ternary.flags[AclFlagNonFirst]);
    slot_present             = (op.kind == OP_RESOLVE) ? op.resolve.hit : current.slot.valid;
    direction                = vfw_dir_decision_t'(rec.seg.upper ? base.upper_dir : base.lower_dir);
    acl_direction            = '0;
    acl_direction.valid      = 1'b1;
    acl_direction.action     = acl_action;
    acl_direction.mirror     = op.acl.rsp.hit && op.acl.rsp.mirror;
    acl_direction.rule_valid = op.acl.rsp.hit;
    acl_direction.rule       = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
    acl_direction.generation = rec.generation;
    if (icmp) begin
      acl_direction = vfw_dir_decision_t'(with_icmp_source(vfw_dir_state_t'(acl_direction),
                                                           op.acl.acl_key.src_port));
    end
  end

  // New connection slot from the frame key, the ACL answer and the initial
  // state that the first frame's check left in the copy. The direction from
  // the key stages already puts an echo reply's destination lower.

  always_comb begin
    logic [  AddrBits-1:0] lower_addr;
    logic [  AddrBits-1:0] upper_addr;
    logic [L4PortBits-1:0] lower_port;
    logic [L4PortBits-1:0] upper_port;
    lower_addr = op.acl.upper ? op.acl.acl_key.ternary.dst_addr : op.acl.acl_key.ternary.src_addr;
    upper_addr = op.acl.upper ? op.acl.acl_key.ternary.src_addr : op.acl.acl_key.ternary.dst_addr;
    lower_port = op.acl.upper ? op.acl.acl_key.dst_port : op.acl.acl_key.src_port;
    upper_port = op.acl.upper ? op.acl.acl_key.src_port : op.acl.acl_key.dst_port;
    if (reply) begin
      lower_port = {echo_request_type(op.acl.acl_key.ternary.protocol),
                    op.acl.acl_key.src_port[7:0]};
      upper_port = op.acl.acl_key.dst_port;
    end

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
    if (icmp && op.acl.upper) begin
      new_slot.upper_dir = with_icmp_source(new_slot.upper_dir, op.acl.acl_key.src_port);
    end else if (icmp) begin
      new_slot.lower_dir = with_icmp_source(new_slot.lower_dir, op.acl.acl_key.src_port);
    end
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

  // First frame of a new connection. With its last beat in, the
  // frame keeps the connection, or deletes it when errored. Otherwise it is
  // counted as the one originator in flight, and its last beat settles it.
  typedef struct packed {
    logic done;
    logic provisional;
    logic create;
    logic doom;
    logic pending;
  } settle_t;

  function automatic settle_t settle_first(input logic last_beat, input logic error);
    settle_t settle;
    settle.done        = last_beat;
    settle.provisional = !last_beat || error;
    settle.create      = last_beat && !error;
    settle.doom        = last_beat && error;
    settle.pending     = !last_beat;
    return settle;
  endfunction

  // Decision of the first frame once its insert has a way. The new slot
  // waited in the state copy, so the insert queues need not carry it.
  vfw_slot_t inserted_slot;

  assign inserted_slot = current.slot;

  // A reopened connection: the state of a new one, the ACL's rule
  vfw_slot_t reopened;

  always_comb begin
    reopened            = with_state(current.slot, step_next);
    reopened.generation = rec.generation;
    reopened.rule       = new_slot.rule;
    reopened.rule_valid = new_slot.rule_valid;
    reopened.action     = new_slot.action;
    reopened.mirror     = new_slot.mirror;
    reopened.last_seen  = now;
  end

  always_comb begin
    vfw_slot_t checked;
    settle_t   settle;
    logic      settle_now;
    settle_now        = 1'b0;
    settle            = '0;
    verdict           = '0;
    verdict_valid     = 1'b0;
    change            = '0;
    change.valid      = valid && op.has_entry;
    change.entry      = op.entry;
    write_copy        = 1'b0;
    copy_planned      = current;
    pending_now       = 1'b0;
    pending_noop      = 1'b0;
    to_acl            = 1'b0;
    acl_existing      = 1'b0;
    insert_now        = 1'b0;
    admission_ask     = 1'b0;
    writeback_now     = 1'b0;
    deny_event        = 1'b0;
    create_event      = 1'b0;
    delete_event      = 1'b0;
    doom              = 1'b0;
    reopen_hold       = 1'b0;
    originator        = rec.seg.upper == base.orig_upper;
    checked           = with_state(base, step_next);
    checked.last_seen = now;

    if (valid) begin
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
            copy_planned        = '0;
            copy_planned.bank   = op.resolve.bank;
            copy_planned.row    = op.resolve.row;
            copy_planned.way    = op.resolve.way;
            copy_planned.slot   = op.resolve.slot;
          end
          if ((op.kind == OP_POP && (op.pop_doomed || flushing))
              || (op.kind == OP_RESOLVE && flushing)) begin
            // The entry is doomed by a delete or a flush, and the frame
            // is not looked up. A revalidation delete gives its own reason.
            verdict_valid = 1'b1;
            verdict       = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            if (op.kind == OP_POP && op.pop_doomed && op.pop_reason == DROP_REVALIDATED) begin
              verdict = drop_decision(op.handle, rec, DROP_REVALIDATED, SRC_CONN);
            end
            change.done = 1'b1;
            if (op.kind == OP_RESOLVE) begin
              change.set_phase   = 1'b1;
              change.phase       = PHASE_DROPPED;
              change.drop_reason = DROP_NOT_READY;
            end
          end else if (op.kind != OP_RESOLVE && !fresh && current.doomed) begin
            // The entry was doomed after this frame matched it and before
            // its check, which the tracker's phase did not yet show. The
            // delete is already scheduled, so the frame drops as the
            // waiting frames do.
            verdict_valid = 1'b1;
            verdict       = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            if (current.revalidated) begin
              verdict = drop_decision(op.handle, rec, DROP_REVALIDATED, SRC_CONN);
            end
            change.done = 1'b1;
          end else if (rec.stateless && !fresh) begin
            // Decision entry: the frame's direction takes its decision, or
            // is looked up in the ACL through the entry while later frames
            // of the key wait
            if (slot_present && direction.valid) begin
              verdict_valid = 1'b1;
              verdict = entry_decision(op.handle, rec, direction);
              change.done = 1'b1;
              // Refresh once per tick, so a busy entry writes back at most
              // once a tick
              if (base.last_seen != now) begin
                write_copy                  = 1'b1;
                copy_planned.slot           = base;
                copy_planned.slot.last_seen = now;
                change.changed              = 1'b1;
                change.clean                = 1'b0;
              end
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
              copy_planned            = '0;
              copy_planned.slot       = with_state('0, step_next);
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
          end else if (step_accept && step_reopen) begin
            // A SYN that reopens a closed connection is looked up in the ACL
            // as a miss is, and later frames of the key wait for it. A
            // connection found by a bucket read keeps the place and copy
            // that the read gave above.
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
                // An unchanged slot is written back as it is, so that the
                // wide compare decides only the change and not the copy
                if (!eof_error) begin
                  write_copy        = 1'b1;
                  copy_planned.slot = checked;
                end
                if (!eof_error && checked != base) begin
                  change.changed = 1'b1;
                  change.clean   = 1'b0;
                end
                // A provisional connection is kept by the first originator
                // frame that ends clean, and deleted when the last one in
                // flight ends in error
                if (copy_planned.provisional && originator) begin
                  write_copy = 1'b1;
                  if (!eof_error) begin
                    copy_planned.provisional = 1'b0;
                    create_event             = 1'b1;
                  end else if (copy_planned.originators == '0) begin
                    doom = 1'b1;
                  end
                end
              end else begin
                pending_now = 1'b1;
                if (copy_planned.provisional && originator) begin
                  write_copy               = 1'b1;
                  copy_planned.originators = copy_planned.originators + 1'b1;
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
          end else if (op.acl.existing && current.doomed) begin
            // The walk doomed the connection while this frame was in the
            // ACL. The delete is already scheduled, so the frame drops as
            // the waiting frames do and the entry stays doomed until it
            // leaves the tracker, never resident or written back again.
            verdict_valid = 1'b1;
            verdict       = drop_decision(op.handle, rec, DROP_NOT_READY, SRC_FAIL_MODE);
            if (current.revalidated) begin
              verdict = drop_decision(op.handle, rec, DROP_REVALIDATED, SRC_CONN);
            end
            change.done = 1'b1;
          end else if (!rec.stateless && op.acl.existing) begin
            // A reopening SYN: an allow restarts the connection in its slot
            // with the new rule, a deny leaves it as it was. The restart is
            // the SYN's update, so it needs a clean last beat, and the answer
            // is held for a last beat still to come.
            verdict_valid    = 1'b1;
            change.set_phase = 1'b1;
            change.phase     = PHASE_RESIDENT;
            if (acl_allow) begin
              verdict = connection_decision(op.handle, rec, reopened,
                                            new_slot.rule_valid ? SRC_RULE : SRC_DEFAULT);
              // A copy loaded by a bucket read holds the first way only, so
              // the upper address bits come from the SYN's own key
              write_copy = !eof_in || !eof_error;
              copy_planned.lower_high = new_high.lower_high;
              copy_planned.upper_high = new_high.upper_high;
              if (!eof_in) begin
                reopen_hold = 1'b1;
                pending_now = 1'b1;
              end else begin
                change.done = 1'b1;
                if (!eof_error) begin
                  copy_planned.slot        = reopened;
                  copy_planned.provisional = 1'b0;
                  change.changed           = 1'b1;
                  create_event             = 1'b1;
                end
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
              copy_planned.slot.last_seen = now;
              if (op.acl.upper) begin
                copy_planned.slot.upper_dir = vfw_dir_state_t'(acl_direction);
              end else begin
                copy_planned.slot.lower_dir = vfw_dir_state_t'(acl_direction);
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
            // A new connection asks its zone's admission, which answers in
            // this cycle. A refusal is shared with the waiting frames as a
            // deny is.
            admission_ask = 1'b1;
            if (admitted) begin
              insert_now        = 1'b1;
              write_copy        = 1'b1;
              copy_planned      = '0;
              copy_planned.slot = new_slot;
              if (new_slot.ipv6) begin
                copy_planned.lower_high = new_high.lower_high;
                copy_planned.upper_high = new_high.upper_high;
              end
            end else begin
              verdict_valid = 1'b1;
              verdict = drop_decision(op.handle, rec, DROP_ADMISSION,
                                      op.acl.rsp.hit ? SRC_RULE : SRC_DEFAULT);
              verdict.decision.rule_valid = op.acl.rsp.hit;
              verdict.decision.rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
              change.done = 1'b1;
              change.set_phase = 1'b1;
              change.phase = PHASE_DROPPED;
              change.drop_reason = DROP_ADMISSION;
              change.drop_rule_valid = op.acl.rsp.hit;
              change.drop_rule = op.acl.rsp.hit ? op.acl.rsp.rule : '0;
            end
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
            copy_planned = '0;
            copy_planned.provisional = 1'b1;
            copy_planned.bank = op.inserted.bank;
            copy_planned.row = op.inserted.row;
            copy_planned.way = op.inserted.way;
            copy_planned.lower_high = current.lower_high;
            copy_planned.upper_high = current.upper_high;
            copy_planned.slot = inserted_slot;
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
              copy_planned.provisional = 1'b0;
              create_event = 1'b1;
            end else begin
              settle_now = 1'b1;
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
          if (reopen_held) begin
            // Last beat of a reopening SYN after its ACL answer
            if (!current.doomed && !op.apply_error && step_accept && step_reopen) begin
              write_copy                   = 1'b1;
              copy_planned.slot            = checked;
              copy_planned.slot.generation = reopen_answer.generation;
              copy_planned.slot.rule       = reopen_answer.rule;
              copy_planned.slot.rule_valid = reopen_answer.rule_valid;
              copy_planned.slot.action     = reopen_answer.action;
              copy_planned.slot.mirror     = reopen_answer.mirror;
              copy_planned.provisional     = 1'b0;
              change.changed               = 1'b1;
              create_event                 = 1'b1;
            end
          end else if (!current.doomed) begin
            // A SYN that would only now reopen the connection has had no
            // ACL lookup for it, and leaves the connection alone
            if (!op.apply_error && !op.apply_noop && step_accept && !step_reopen) begin
              write_copy        = 1'b1;
              copy_planned.slot = checked;
            end
            if (!op.apply_error && !op.apply_noop && step_accept && !step_reopen
                && checked != base) begin
              change.changed = 1'b1;
            end
            if (current.provisional && originator) begin
              write_copy               = 1'b1;
              copy_planned.originators = current.originators - 1'b1;
              if (!op.apply_error) begin
                copy_planned.provisional = 1'b0;
                create_event             = 1'b1;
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

        OP_ATTACH: begin
          if (!current.doomed) begin
            doom         = attach_doom;
            delete_event = attach_doom;
            if (attach_write) begin
              write_copy        = 1'b1;
              copy_planned.slot = attach_slot;
              change.changed    = 1'b1;
            end
          end
        end

        default: begin
        end
      endcase

      // Settle a new connection
      if (settle_now) begin
        settle                   = settle_first(eof_in, eof_error);
        change.done              = settle.done;
        copy_planned.provisional = settle.provisional;
        create_event             = settle.create;
        doom                     = settle.doom;
        pending_now              = settle.pending;
        pending_noop             = settle.pending;
        if (settle.pending) copy_planned.originators = InflightBits'(1);
      end

      // Deleting a provisional slot: the frames still to come on the entry
      // are dropped as not ready until the delete is acknowledged
      if (doom) begin
        write_copy               = 1'b1;
        copy_planned.doomed      = 1'b1;
        copy_planned.revalidated = op.kind == OP_ATTACH;
        change.set_phase         = 1'b1;
        change.phase             = PHASE_DOOMED;
        change.drop_reason       = (op.kind == OP_ATTACH) ? DROP_REVALIDATED : DROP_NOT_READY;
        change.writeback         = 1'b1;
        change.clean             = 1'b1;
        change.changed           = 1'b0;
      end
    end
  end

  // The key and rule fields of the written copy are chosen by the operation
  // alone, because a copy is only used when it is written. The case above
  // picks them through the step's verdict and compares, which sit on the
  // path to the forwarding register. A new frame's copy holds no key, a
  // reopen takes its rule from the ACL answer or the held answer, and every
  // other write keeps the key and rule of the slot that the operation
  // started from.
  vfw_slot_t copy_source;

  always_comb begin
    unique case (op.kind)
      OP_RESOLVE:       copy_source = op.resolve.hit ? op.resolve.slot : '0;
      OP_CHECK, OP_POP: copy_source = fresh ? '0 : current.slot;
      OP_ACL: begin
        copy_source = op.acl.existing ? current.slot : new_slot;
        if (op.acl.existing && !rec.stateless && eof_in && !eof_error) begin
          copy_source.generation = rec.generation;
          copy_source.rule       = new_slot.rule;
          copy_source.rule_valid = new_slot.rule_valid;
          copy_source.action     = new_slot.action;
          copy_source.mirror     = new_slot.mirror;
        end
      end
      OP_APPLY: begin
        copy_source = current.slot;
        if (reopen_held) begin
          copy_source.generation = reopen_answer.generation;
          copy_source.rule       = reopen_answer.rule;
          copy_source.rule_valid = reopen_answer.rule_valid;
          copy_source.action     = reopen_answer.action;
          copy_source.mirror     = reopen_answer.mirror;
        end
      end
      OP_ATTACH:        copy_source = attach_write ? attach_slot : current.slot;
      default:          copy_source = current.slot;
    endcase

    copy_next                     = copy_planned;
    copy_next.slot.valid          = copy_source.valid;
    copy_next.slot.decision_entry = copy_source.decision_entry;
    copy_next.slot.ipv6           = copy_source.ipv6;
    copy_next.slot.second_half    = copy_source.second_half;
    copy_next.slot.zone           = copy_source.zone;
    copy_next.slot.protocol       = copy_source.protocol;
    copy_next.slot.generation     = copy_source.generation;
    copy_next.slot.rule           = copy_source.rule;
    copy_next.slot.rule_valid     = copy_source.rule_valid;
    copy_next.slot.action         = copy_source.action;
    copy_next.slot.mirror         = copy_source.mirror;
    copy_next.slot.lower_addr     = copy_source.lower_addr;
    copy_next.slot.upper_addr     = copy_source.upper_addr;
    copy_next.slot.lower_port     = copy_source.lower_port;
    copy_next.slot.upper_port     = copy_source.upper_port;
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // The record comes apart from the operation, a write-back's place is used
  // by the stage, an insert answer's slot is taken from the state copy, and
  // the state fields of the copy come from the case
  logic unused_fields;

  assign unused_fields = ^{
    op.rec,
    op.bank,
    op.row,
    op.way,
    op.inserted.data,
    copy_source.orig_upper,
    copy_source.last_seen,
    copy_source.state,
    copy_source.lower_dir,
    copy_source.upper_dir,
    copy_source.spare,
    reopen_answer.index,
    reopen_answer.entry
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The outcome holds no state. Its clock and reset only sample these checks
  // and hold them off until the first reset, since a random start state can
  // show a valid operation before then.
  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !verdict_valid || verdict.decision.action != ACT_DROP
      || verdict.decision.reason != DROP_NONE)
  else $error("outcome: drop without a reason");

  a_change_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !(write_copy || to_acl || insert_now || pending_now) || op.has_entry)
  else $error("outcome: entry change for an operation without an entry");

  a_insert_acl :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !insert_now || op.kind == OP_ACL)
  else $error("outcome: insert from an operation other than an ACL answer");

  a_decided_or_acl :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !(verdict_valid && to_acl))
  else $error("outcome: frame both decided and sent to the ACL");

  // Section 7.7, rule 6: no frame decided after its connection was doomed
  // leaves by that connection
  a_doomed_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !(verdict_valid && op.kind inside {OP_CHECK, OP_POP} && !op.pop_doomed
                  && !flushing && !fresh && current.doomed)
      || (verdict.decision.action == ACT_DROP
          && verdict.decision.reason == (current.revalidated ? DROP_REVALIDATED
                                                              : DROP_NOT_READY)))
  else $error("outcome: frame decided by a doomed connection");

  a_copy_planned :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !write_copy || copy_next == copy_planned)
  else $error("outcome: copy key or rule fields differ from the operation's case");

  // No write-back carries a doomed copy, which would rewrite the slot after
  // its delete
  a_writeback_live :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !(writeback_now && current.doomed))
  else $error("outcome: write-back of a doomed connection");
`endif

endmodule
