// ============================================================================
// vfw_lookup_state.sv : state stage of tracker entries
// ============================================================================

module vfw_lookup_state
  import vfw_pkg::*;
  import vfw_conn_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  vfw_cfg_t    CFG          = VfwCfgDefault,
    parameter  type         req_t        = vfw_lookup_req_t,
    parameter  type         cmd_t        = vfw_entry_cmd_t,
    parameter  type         decision_t   = vfw_lookup_decision_t,
    parameter  type         event_t      = vfw_event_t,
    parameter  type         eof_t        = vfw_eof_t,
    parameter  type         bank_req_t   = vfw_bank_req_t,
    parameter  type         insert_req_t = vfw_insert_req_t,
    parameter  type         attach_rsp_t = vfw_attach_rsp_t,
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

    // Admission of a new connection, answered in the same cycle
    output logic                admit_valid,
    output logic [ZoneBits-1:0] admit_zone,
    input  logic                admit_ok,

    // Write-backs to the table
    output logic      op_valid,
    input  logic      op_ready,
    output bank_req_t op_req,

    output logic      decision_valid,
    output decision_t decision,

    output logic   event_valid,
    output event_t event_out,

    // Sweeper order to an attached entry, taken in its step cycle, and
    // whether it doomed the entry, with the copy's rule and generation
    input  logic            attach_valid,
    output logic            attach_ready,
    input  vfw_attach_cmd_t attach,
    output attach_rsp_t     attach_rsp,

    // Generations with a reopening SYN's answer held for its last beat
    output logic [1:0] reopen_busy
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
      .attach_valid   (attach_valid && !attach_ready),
      .attach_entry   (attach.entry),
      .decision_room  (decision_room),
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

  // Loaded in each cycle, without an enable, because read_valid_q alone
  // marks an operation
  always_ff @(posedge clk) begin
    read_op_q <= pick;
  end

  logic           record_read;
  vfw_frame_rec_t rec_rdata;

  assign record_read = pick_valid && !(pick.kind inside {OP_CHECK, OP_WRITEBACK, OP_ATTACH});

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

  // The copy RAM is written a cycle after the step, to keep the step off
  // the RAM's setup, so the operation now here read it before either of the
  // last two writes landed. Both are forwarded, the newer first, with the
  // entry compares made when the operation was picked.
  logic           forward_valid_q;
  entry_t         forward_entry_q;
  copy_t          forward_slot_q;
  logic           older_valid_q;
  copy_t          older_slot_q;
  logic           use_newer_q;
  logic           use_older_q;

  op_t            op;
  vfw_frame_rec_t rec;
  copy_t          current;
  handle_bits_t   handle;

  // The queue heads came with the operation, so each queue is taken at the
  // pick and the next head can be picked in the following cycle
  assign op            = read_op_q;
  assign resolve_take  = resolve_open_take || (pick_valid && pick.kind == OP_RESOLVE);
  assign inserted_take = pick_valid && pick.kind == OP_INSERTED;
  assign acl_take      = pick_valid && pick.kind == OP_ACL;
  assign rec           = (op.kind == OP_CHECK) ? op.rec : rec_rdata;
  assign handle        = handle_bits_t'(op.handle);
  assign status_handle = handle;

  always_ff @(posedge clk) begin
    use_newer_q <= read_valid_q && op.has_entry && op.entry == pick.entry;
    use_older_q <= forward_entry_q == pick.entry;
  end

  always_comb begin
    if (use_newer_q && forward_valid_q) begin
      current = forward_slot_q;
    end else if (use_older_q && older_valid_q) begin
      current = older_slot_q;
    end else begin
      current = copy_rdata;
    end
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
      .clk      (clk),
      .rst_n    (rst_n),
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

  decision_t      verdict;
  logic           verdict_valid;
  cmd_t           change;
  logic           write_copy;
  copy_t          copy_next;
  logic           doom;
  logic           pending_now;
  logic           pending_noop;
  logic           to_acl;
  logic           acl_existing;
  logic           insert_now;
  logic           admission_ask;
  logic           writeback_now;
  logic           deny_event;
  logic           create_event;
  logic           delete_event;
  vfw_slot_t      new_slot;
  vfw_slot_high_t new_high;
  logic           reopen_hold;
  logic           reopen_held;
  vfw_reopen_t    reopen_answer;

  // A reopening SYN's answer waits here for its last beat. Only the frame
  // that a port is still receiving can hold one, and the port's next frame
  // reaches the ACL answers only after that last beat's update was taken,
  // since updates go first, so one place a port is enough. A walk order that
  // the entry's copy takes is taken by the held answer as well, so that the
  // restart carries it. An order that dooms the copy leaves the answer, and
  // the doomed copy refuses the restart at the last beat. A copy already of
  // the walk's generation takes no order, and the answer keeps its own.
  logic              [Ports-1:0] reopen_valid_q;
  vfw_reopen_t       [Ports-1:0] reopen_q;
  logic                          attach_taken;
  vfw_dir_decision_t             reopen_order;

  assign reopen_answer = reopen_q[op.handle.port];
  assign reopen_held   = op.kind == OP_APPLY && reopen_valid_q[op.handle.port]
      && reopen_answer.index == op.handle.index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reopen_valid_q <= '0;
    end else if (read_valid_q) begin
      if (reopen_held) reopen_valid_q[op.handle.port] <= 1'b0;
      if (reopen_hold) reopen_valid_q[op.handle.port] <= 1'b1;
    end
  end

  // Set a cycle after the hold, in the cycle that the flow controller stops
  // counting the SYN, so that the drain sees its generation busy throughout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reopen_busy <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        reopen_busy[g] <= 1'b0;
        for (int p = 0; p < Ports; p++) begin
          if (reopen_valid_q[p] && reopen_q[p].generation == 1'(g)) reopen_busy[g] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q && reopen_hold) begin
      reopen_q[op.handle.port].index      <= op.handle.index;
      reopen_q[op.handle.port].entry      <= op.entry;
      reopen_q[op.handle.port].generation <= rec.generation;
      reopen_q[op.handle.port].rule_valid <= new_slot.rule_valid;
      reopen_q[op.handle.port].rule       <= new_slot.rule;
      reopen_q[op.handle.port].action     <= new_slot.action;
      reopen_q[op.handle.port].mirror     <= new_slot.mirror;
    end

    // Walk order: the generation, and a revalidated originator decision
    for (int p = 0; p < Ports; p++) begin
      if (attach_taken && reopen_valid_q[p] && reopen_q[p].entry == op.entry) begin
        reopen_q[p].generation <= attach.generation;
        if (attach.decisions_valid) begin
          reopen_q[p].rule_valid <= reopen_order.rule_valid;
          reopen_q[p].rule       <= reopen_order.rule;
          reopen_q[p].action     <= reopen_order.action;
          reopen_q[p].mirror     <= reopen_order.mirror;
        end
      end
    end
  end

  assign reopen_order = attach.decisions[current.slot.orig_upper];

  vfw_lookup_outcome #(
      .op_t      (op_t),
      .copy_t    (copy_t),
      .cmd_t     (cmd_t),
      .decision_t(decision_t)
  ) u_outcome (
      .clk          (clk),
      .rst_n        (rst_n),
      .valid        (read_valid_q),
      .op           (op),
      .rec          (rec),
      .current      (current),
      .base         (base),
      .fresh        (fresh),
      .step_accept  (step_accept),
      .step_reopen  (step_reopen),
      .step_next    (step_next),
      .eof_in       (eof_in),
      .eof_error    (eof_error),
      .flushing     (flushing),
      .now          (now),
      .admitted     (admit_ok),
      .attach       (attach),
      .reopen_held  (reopen_held),
      .reopen_answer(reopen_answer),
      .verdict_valid(verdict_valid),
      .verdict      (verdict),
      .change       (change),
      .write_copy   (write_copy),
      .copy_next    (copy_next),
      .pending_now  (pending_now),
      .pending_noop (pending_noop),
      .to_acl       (to_acl),
      .acl_existing (acl_existing),
      .insert_now   (insert_now),
      .admission_ask(admission_ask),
      .writeback_now(writeback_now),
      .deny_event   (deny_event),
      .create_event (create_event),
      .delete_event (delete_event),
      .doom         (doom),
      .attach_taken (attach_taken),
      .reopen_hold  (reopen_hold),
      .new_slot     (new_slot),
      .new_high     (new_high)
  );

  // The ACL key holds the frame's zone, so the admission reads it from the
  // operation's registers rather than from the record RAM
  assign attach_ready       = read_valid_q && op.kind == OP_ATTACH;
  assign admit_valid        = admission_ask;
  assign admit_zone         = op.acl.acl_key.ternary.zone;
  assign copy_write         = forward_valid_q;
  assign copy_waddr         = forward_entry_q;
  assign copy_wdata         = forward_slot_q;

  assign set_pending        = pending_now;
  assign set_pending_handle = handle;
  assign set_pending_noop   = pending_noop;

  // Answer to a walk order
  assign attach_rsp.doomed     = delete_event;
  assign attach_rsp.rule       = current.slot.rule;
  assign attach_rsp.generation = current.slot.generation;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
      older_valid_q   <= 1'b0;
    end else begin
      forward_valid_q <= write_copy;
      older_valid_q   <= forward_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    forward_entry_q <= op.entry;
    forward_slot_q  <= copy_next;
    older_slot_q    <= forward_slot_q;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  // Event fields are chosen by the operation and the ACL action, not by the
  // event kind, because a create waits for the step and the copy read. A
  // deny only follows an ACL answer that drops, and a create never does. The
  // only create at an ACL answer is a reopen's, whose key is the frame's own,
  // so every ACL answer takes the fields of the frame's key. Every other
  // create takes those of the connection's copy, which the step leaves alone,
  // and the rule of the copy written, which is a held reopen's.
  typedef struct packed {
    logic [RuleBits-1:0] rule;
    logic                generation;
  } event_rule_t;

  logic        event_deny;
  event_rule_t copy_rule;
  event_rule_t event_rule;

  assign event_deny = op.kind == OP_ACL
      && (op.acl.rsp.hit ? op.acl.rsp.action : rec.no_match) == ACT_DROP;
  assign copy_rule = '{rule: copy_next.slot.rule, generation: copy_next.slot.generation};
  assign event_rule = (op.kind == OP_ACL) ? '{rule: new_slot.rule, generation: rec.generation}
      : copy_rule;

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
    insert_push_info.data      <= '0;

    event_out                  <= '0;
    event_out.port             <= op.handle.port;
    event_out.kind             <= event_deny ? EVENT_DENY : EVENT_CREATE;
    event_out.rule             <= event_rule.rule;
    event_out.generation       <= event_rule.generation;
    if (op.kind == OP_ACL) begin
      event_out.zone       <= new_slot.zone;
      event_out.protocol   <= new_slot.protocol;
      event_out.ipv6       <= new_slot.ipv6;
      event_out.lower_addr <= mapped(new_slot.ipv6, new_slot.lower_addr, new_high.lower_high);
      event_out.upper_addr <= mapped(new_slot.ipv6, new_slot.upper_addr, new_high.upper_high);
      event_out.lower_port <= new_slot.lower_port;
      event_out.upper_port <= new_slot.upper_port;
    end else begin
      event_out.zone <= current.slot.zone;
      event_out.protocol <= current.slot.protocol;
      event_out.ipv6 <= current.slot.ipv6;
      event_out.lower_addr <= mapped(
          current.slot.ipv6, current.slot.lower_addr, current.lower_high
      );
      event_out.upper_addr <= mapped(
          current.slot.ipv6, current.slot.upper_addr, current.upper_high
      );
      event_out.lower_port <= current.slot.lower_port;
      event_out.upper_port <= current.slot.upper_port;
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
  // the arbiter's path. The step's own push only selects between two counts
  // made without it, because it comes last, from the copy RAM.
  logic                   insert_room_q;
  logic                   op_room_q;
  logic [OpCountBits+1:0] op_places_used;

  assign op_places_used = (OpCountBits + 2)'(op_count) + (OpCountBits + 2)'(writeback_push_q)
      + (OpCountBits + 2)'(pick_valid && pick.kind == OP_WRITEBACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_room_q <= 1'b1;
      op_room_q     <= 1'b1;
    end else begin
      insert_room_q <= 32'(insert_count) + 32'(insert_push) + 32'(insert_now)
          + 32'(pick_valid && pick.kind == OP_ACL) < InsertDepth;
      op_room_q <= (writeback_now || doom) ? 32'(op_places_used) + 1 < WritebackPlaces
          : 32'(op_places_used) < WritebackPlaces;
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
  // by the tracker and the queues. A held answer takes the rule and action
  // of the walk's decision, and its generation from the order.
  logic unused_fields;

  assign unused_fields = ^{
    match_req.key,
    match_req.acl_key,
    match_req.upper,
    reopen_order.valid,
    reopen_order.generation,
    reopen_order.spare
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Age of each frame's end-of-frame report, for the bound on unseen updates
  localparam int unsigned UpdateSeenCycles = 3;

  int unsigned cycle_q;
  int unsigned last_beat_q[Handles];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (eof_valid[p]) last_beat_q[handle_bits_t'(eof[p].handle)] <= cycle_q;
    end
  end

  // A check that enters the stage while an update waits finds that update's
  // report less than UpdateSeenCycles old. The queue is in report order, so
  // its head is the oldest.
  a_update_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && pick.kind inside {OP_CHECK, OP_POP} && apply_valid
      |-> cycle_q - last_beat_q[handle_bits_t'(apply_head.handle)] < UpdateSeenCycles)
  else
    $error(
        "state: check of frame %0d/%0d passed over an update reported %0d cycles before",
        pick.handle.port,
        pick.handle.index,
        cycle_q - last_beat_q[handle_bits_t'(apply_head.handle)]
    );

  a_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      create_event || deny_event |-> event_deny == deny_event)
  else $error("state: event kind differs from the one its fields were chosen for");

  // A create record carries the key and rule of the connection's new copy,
  // with every address bit
  a_create_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      create_event |=> event_out.kind == EVENT_CREATE
      && event_out.zone == $past(copy_next.slot.zone)
      && event_out.protocol == $past(copy_next.slot.protocol)
      && event_out.ipv6 == $past(copy_next.slot.ipv6)
      && event_out.lower_addr == $past(mapped(
          copy_next.slot.ipv6, copy_next.slot.lower_addr, copy_next.lower_high))
      && event_out.upper_addr == $past(mapped(
          copy_next.slot.ipv6, copy_next.slot.upper_addr, copy_next.upper_high))
      && event_out.lower_port == $past(copy_next.slot.lower_port)
      && event_out.upper_port == $past(copy_next.slot.upper_port)
      && event_out.rule == $past(copy_rule.rule)
      && event_out.generation == $past(copy_rule.generation))
  else $error("state: create event fields differ from the connection's new copy");

  a_reopen_one_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q && reopen_hold |-> !reopen_valid_q[op.handle.port])
  else $error("state: a second reopen held for port %0d", op.handle.port);

  // The old generation drains only once none of its answers is held, so a
  // walk's order meets held answers of its own generation alone, and a
  // keeping order needs no retired-rule test on them
  for (genvar p = 0; p < Ports; p++) begin : g_reopen_order
    a_reopen_order_generation :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid_q && op.kind == OP_ATTACH && reopen_valid_q[p] && reopen_q[p].entry == op.entry
        |-> reopen_q[p].generation == attach.generation)
    else
      $error(
          "state: walk order of generation %0d meets a reopen of port %0d held in generation %0d",
          attach.generation,
          p,
          reopen_q[p].generation
      );
  end

  // A walk's order is skipped only for a copy already of its generation, and
  // a copy that takes it keeps no decision of another generation that the
  // order did not give
  /* verilator lint_off UNUSEDSIGNAL */
  vfw_dir_decision_t attached_lower;
  vfw_dir_decision_t attached_upper;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0]        attached_stale;

  assign attached_lower = vfw_dir_decision_t'(copy_next.slot.lower_dir);
  assign attached_upper = vfw_dir_decision_t'(copy_next.slot.upper_dir);
  assign attached_stale[0] = copy_next.slot.decision_entry && attached_lower.valid
      && attached_lower.generation != attach.generation
      && !(attach.decisions_valid && attach.decisions[0].valid);
  assign attached_stale[1] = copy_next.slot.decision_entry && attached_upper.valid
      && attached_upper.generation != attach.generation
      && !(attach.decisions_valid && attach.decisions[1].valid);

  a_attach_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q && op.kind == OP_ATTACH && current.slot.valid && !current.doomed
      && !attach_taken && !doom |-> current.slot.generation == attach.generation)
  else
    $error(
        "state: walk order of generation %0d skipped for a copy of generation %0d",
        attach.generation,
        current.slot.generation
    );

  a_attach_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_taken |-> copy_next.slot.generation == attach.generation && attached_stale == '0)
  else
    $error(
        "state: copy that took a walk order of generation %0d keeps decisions %b of the other",
        attach.generation,
        attached_stale
    );

  // A doomed copy's answer names the copy written in the next cycle
  a_attach_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_ready && attach_rsp.doomed |=> forward_valid_q && forward_slot_q.doomed
      && forward_slot_q.slot.rule == $past(attach_rsp.rule)
      && forward_slot_q.slot.generation == $past(attach_rsp.generation))
  else
    $error(
        "state: doom answered with rule %0d in generation %0d, copy written with rule %0d in %0d",
        $past(attach_rsp.rule),
        $past(attach_rsp.generation),
        forward_slot_q.slot.rule,
        forward_slot_q.slot.generation
    );

  a_record_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_read && match_valid |-> pick.handle != match_req.handle)
  else $error("state: frame record read in the cycle it is written");

  // The tracker counts each write-back and delete from its entry change
  a_writeback_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_push_q == (cmd.valid && cmd.writeback)
      && (!writeback_push_q || cmd.entry == entry_t'(writeback_req_q.tag)))
  else $error("state: write-back or delete pushed without the tracker's entry change");

`endif

endmodule
