// ============================================================================
// vfw_miss_tracker.sv : in-flight flow entries, lookup outcomes and releases
// ============================================================================

module vfw_miss_tracker
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  vfw_cfg_t    CFG        = VfwCfgDefault,
    parameter  type         req_t      = vfw_lookup_req_t,
    parameter  type         cmd_t      = vfw_entry_cmd_t,
    parameter  type         key_t      = vfw_key_t,
    parameter  type         handle_t   = vfw_handle_t,
    parameter  type         lock_req_t = vfw_lock_req_t,
    parameter  type         lock_rsp_t = vfw_lock_rsp_t,
    parameter  int unsigned SPARE      = 16,
    parameter  int unsigned TAG_BITS   = 32,
    parameter  int unsigned SPILLS     = 2,
    localparam int unsigned Entries    = CFG.tracker_entries,
    localparam int unsigned EntryBits  = TrackerBits,
    localparam int unsigned BusyPoints = 2,
    localparam int unsigned FrameBits  = $bits(handle_t)
) (
    input logic clk,
    input logic rst_n,

    input logic [5:0] miss_cap,

    // A flush takes no new lookups and lets every entry go once idle
    input logic flushing,

    // Lookups from the key pipeline, with the tag of their key
    input logic                req_valid,
    input req_t                req,
    input logic [TAG_BITS-1:0] req_tag,

    // Match result, one cycle after the compare stage
    output logic                 match_valid,
    output req_t                 match_req,
    output logic                 match_check,     // resident entry, check now
    output logic                 match_append,    // joins the waiting list
    output logic                 match_alloc,     // new entry, read the buckets
    output logic                 match_uncached,  // fragment or stateless
    output logic                 match_busy,      // no entry for the miss
    output logic [EntryBits-1:0] match_entry,
    input  logic                 read_room,

    // Entry changes from the state stage, and misses that go to the ACL
    // without passing through it
    input cmd_t                 cmd,
    input logic                 open_valid,
    input logic [EntryBits-1:0] open_entry,

    // Entries with an operation in the state stage
    input logic [BusyPoints-1:0]                busy_valid,
    input logic [BusyPoints-1:0][EntryBits-1:0] busy_entry,

    // Next waiting frame of a resolved entry
    output logic                        pop_valid,
    output logic        [EntryBits-1:0] pop_entry,
    output handle_t                     pop_handle,
    output logic                        pop_dropped,
    output logic                        pop_doomed,
    output vfw_reason_e                 pop_reason,
    output logic                        pop_first_upper,
    output logic                        pop_first_generation,
    output logic                        pop_rule_valid,
    output logic        [ RuleBits-1:0] pop_rule,
    input  logic                        pop_take,

    // Idle changed entry to write back
    output logic                     writeback_valid,
    output logic [    EntryBits-1:0] writeback_entry,
    output logic [     BankBits-1:0] writeback_bank,
    output logic [BucketRowBits-1:0] writeback_row,
    output logic [      WayBits-1:0] writeback_way,
    input  logic                     writeback_take,
    input  logic                     writeback_ack,
    input  logic [    EntryBits-1:0] writeback_ack_entry,

    // Sweeper locks, matched against the entries as lookups are
    input  logic                     lock_valid,
    output logic                     lock_ready,
    input  lock_req_t                lock_req,
    input  logic      [TAG_BITS-1:0] lock_tag,
    output logic                     lock_rsp_valid,
    output lock_rsp_t                lock_rsp,

    // Release of the sweeper's entry. Frames that waited on it read the
    // buckets again, or drop as revalidated after a revalidation delete.
    input  logic                    unlock_valid,
    output logic                    unlock_ready,
    input  logic    [EntryBits-1:0] unlock_entry,
    input  logic                    unlock_revalidated,
    output logic                    reread_valid,
    output handle_t                 reread_handle,
    output logic                    waiter_first,

    // Order taken for an entry answered as attached
    input logic                 attach_taken,
    input logic [EntryBits-1:0] attach_taken_entry,

    // Entry keys for the bucket reads, answered in cycles the compare leaves
    // free and marked as answered with the data
    input  logic                 key_read,
    input  logic [EntryBits-1:0] key_read_entry,
    output logic                 key_read_done,
    output key_t                 key_read_data,

    output logic empty,
    output logic [Ports-1:0][EntryBits:0] miss_held_count
);

  // ==========================================================================
  // Entry state
  // ==========================================================================

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [TAG_BITS-1:0] tag_t;
  typedef logic [FrameBits-1:0] handle_bits_t;
  typedef logic [FrameBits:0] count_t;

  vfw_entry_phase_e                     phase_q           [Entries];
  logic                                 port_q            [Entries];
  logic                                 miss_held_q       [Entries];
  logic                                 first_upper_q     [Entries];
  logic                                 first_generation_q[Entries];
  vfw_reason_e                          reason_q          [Entries];
  count_t                               inflight_q        [Entries];
  count_t                               waiting_q         [Entries];
  logic                                 pop_busy_q        [Entries];
  logic                                 dirty_q           [Entries];
  logic             [              1:0] writeback_count_q [Entries];
  logic             [     BankBits-1:0] bank_q            [Entries];
  logic             [BucketRowBits-1:0] row_q             [Entries];
  logic             [      WayBits-1:0] way_q             [Entries];

  // Outcome of a dropped first frame, kept for the waiting frames that share
  // it even after a waiting frame of the other direction has started its own
  // lookup through the entry
  logic                                 drop_valid_q      [Entries];
  logic                                 drop_upper_q      [Entries];
  logic                                 drop_generation_q [Entries];
  logic                                 drop_rule_valid_q [Entries];
  logic             [     RuleBits-1:0] drop_rule_q       [Entries];

  logic             [      Entries-1:0] live;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      live[e] = phase_q[e] != PHASE_FREE;
    end
  end

  // Write-backs and deletes issued and not yet acknowledged. A doom can
  // issue its delete while the entry's write-back is still on its way to
  // the table, so the entry counts both, and it stays until both are
  // answered.
  logic writeback_open[Entries];

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      writeback_open[e] = writeback_count_q[e] != '0;
    end
  end

  // ==========================================================================
  // Stage 1: tag compare
  // ==========================================================================

  logic   alloc_now;
  entry_t alloc_entry;
  logic   m1_valid_q;
  logic   m1_lock_q;
  logic   m1_lock_walk_q;
  req_t   m1_req_q;
  logic   cacheable;
  logic   lock_fire;
  logic   compare;
  key_t   compare_key;
  tag_t   compare_tag;

  // A lock request takes the compare in a cycle with no lookup
  assign lock_ready  = !req_valid;
  assign lock_fire   = lock_valid && lock_ready;
  assign compare     = req_valid || lock_fire;
  assign compare_key = req_valid ? req.key : lock_req.key;
  assign compare_tag = req_valid ? req_tag : lock_tag;
  assign cacheable   = !req_valid || !req.rec.fragment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
      m1_lock_q  <= 1'b0;
    end else begin
      m1_valid_q <= req_valid;
      m1_lock_q  <= lock_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid) begin
      m1_req_q <= req;
    end else if (lock_fire) begin
      m1_req_q.key   <= lock_req.key;
      m1_lock_walk_q <= lock_req.walk;
    end
  end

  logic                 hit;
  entry_t               hit_entry;
  logic                 collide;
  logic                 spill_room;
  logic   [Entries-1:0] spilled;

  vfw_miss_tracker_match #(
      .ENTRIES (Entries),
      .TAG_BITS(TAG_BITS),
      .SPILLS  (SPILLS),
      .key_t   (key_t)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .compare       (compare),
      .cacheable     (cacheable),
      .compare_key   (compare_key),
      .compare_tag   (compare_tag),
      .live          (live),
      .stage_key     (m1_req_q.key),
      .hit           (hit),
      .hit_entry     (hit_entry),
      .collide       (collide),
      .spill_room    (spill_room),
      .spilled       (spilled),
      .alloc         (alloc_now),
      .alloc_entry   (alloc_entry),
      .key_read      (key_read),
      .key_read_entry(key_read_entry),
      .key_read_done (key_read_done),
      .key_read_data (key_read_data)
  );

  // ==========================================================================
  // Stage 2: hit, join or allocate
  // ==========================================================================

  logic   free_found;
  entry_t free_entry;
  logic   cap_ok;
  logic   alloc_room;

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!live[e]) begin
        free_found = 1'b1;
        free_entry = entry_t'(e);
      end
    end
  end

  // A key whose tag another live entry holds needs a spill slot as well
  assign cap_ok     = 32'(miss_held_count[m1_req_q.handle.port]) < 32'(miss_cap);
  assign alloc_room = free_found && (!collide || spill_room);

  always_comb begin
    match_valid    = m1_valid_q;
    match_req      = m1_req_q;
    match_check    = 1'b0;
    match_append   = 1'b0;
    match_alloc    = 1'b0;
    match_uncached = 1'b0;
    match_busy     = 1'b0;
    match_entry    = hit_entry;
    if (m1_valid_q) begin
      if (flushing) begin
        match_busy = 1'b1;
      end else if (m1_req_q.rec.fragment) begin
        match_uncached = 1'b1;
      end else if (hit) begin
        if (phase_q[hit_entry] == PHASE_RESIDENT && waiting_q[hit_entry] == '0) begin
          match_check = 1'b1;
        end else begin
          match_append = 1'b1;
        end
      end else if (alloc_room && cap_ok && read_room) begin
        match_alloc = 1'b1;
        match_entry = free_entry;
      end else begin
        match_busy = 1'b1;
      end
    end
  end

  // Lock answers. Only the walk attaches, and only to an entry that holds
  // the connection. Aging and eviction take over an idle clean entry that
  // stays only to save the next frame a bucket read, because such entries
  // stay until the tracker runs short and would otherwise hold aging off.
  logic               lock_grant;
  logic               lock_take;
  logic [Entries-1:0] lingering;
  logic               lock_answer_valid;
  lock_rsp_t          lock_answer;

  assign lock_grant        = m1_lock_q && !hit && alloc_room && !flushing;
  assign lock_take         = m1_lock_q && hit && !m1_lock_walk_q && lingering[hit_entry] && !flushing;
  assign lock_answer_valid = m1_lock_q;

  always_comb begin
    lock_answer = '0;
    if (hit) begin
      lock_answer.entry = hit_entry;
      if (lock_take) begin
        lock_answer.result = LOCK_GRANTED;
      end else if (m1_lock_walk_q && phase_q[hit_entry] == PHASE_RESIDENT) begin
        lock_answer.result = LOCK_ATTACH;
      end else begin
        lock_answer.result = LOCK_HELD;
      end
    end else begin
      lock_answer.entry  = free_entry;
      lock_answer.result = lock_grant ? LOCK_GRANTED : LOCK_FULL;
    end
  end

  // The answer leaves from flops, because it is decided from the key store
  // read and the entry state of its cycle. The entry changes as answered in
  // that cycle, so the sweeper sees it a cycle after the tracker acts on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_rsp_valid <= 1'b0;
    end else begin
      lock_rsp_valid <= lock_answer_valid;
    end
  end

  always_ff @(posedge clk) begin
    lock_rsp <= lock_answer;
  end

  assign alloc_now   = match_alloc || lock_grant;
  assign alloc_entry = free_entry;

  // ==========================================================================
  // Waiting lists
  // ==========================================================================

  logic         join_now;
  logic         append_now;
  handle_bits_t join_handle;
  handle_bits_t list_head      [Entries];
  logic         head_upper     [Entries];
  logic         head_generation[Entries];

  // A joining frame's entry is the hit entry, which is known before the
  // key read decides the hit
  assign join_now    = match_valid && (match_check || match_append);
  assign append_now  = match_valid && match_append;
  assign join_handle = handle_bits_t'(m1_req_q.handle);

  vfw_miss_tracker_lists #(
      .ENTRIES   (Entries),
      .FRAME_BITS(FrameBits)
  ) u_lists (
      .clk            (clk),
      .rst_n          (rst_n),
      .waiting        (waiting_q),
      .join_now       (join_now),
      .append_now     (append_now),
      .join_entry     (hit_entry),
      .join_handle    (join_handle),
      .join_upper     (m1_req_q.upper),
      .join_generation(m1_req_q.rec.generation),
      .cmd_pop        (cmd.valid && cmd.pop),
      .cmd_entry      (cmd.entry),
      .reread_pop     (reread_valid),
      .reread_entry   (unlock_entry),
      .head           (list_head),
      .head_upper     (head_upper),
      .head_generation(head_generation)
  );

  // An entry answered as attached stays until its order has been taken,
  // because the order names it. The walk's lock also keeps the entry it hits
  // in the cycle of the answer, when the hold is not yet set.
  logic   attach_hold_q;
  entry_t attach_hold_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attach_hold_q       <= 1'b0;
      attach_hold_entry_q <= '0;
    end else if (lock_answer_valid && lock_answer.result == LOCK_ATTACH) begin
      attach_hold_q       <= 1'b1;
      attach_hold_entry_q <= lock_answer.entry;
    end else if (attach_taken) begin
      attach_hold_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Waiting frames and write-backs to hand out
  // ==========================================================================

  logic [Entries-1:0] busy;

  always_comb begin
    busy = '0;
    for (int k = 0; k < BusyPoints; k++) begin
      if (busy_valid[k]) busy[busy_entry[k]] = 1'b1;
    end
    if (cmd.valid) busy[cmd.entry] = 1'b1;
  end

  // A clean idle connection stays resident, so that its next frame needs no
  // bucket read, until fewer than SPARE entries are free. One that holds a
  // spill slot goes at once, to leave the slot to the next shared tag.
  logic short_of_entries;

  assign short_of_entries = 32'($countones(~live)) < SPARE;

  logic [Entries-1:0] pop_ready;
  logic [Entries-1:0] head_shares;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      head_shares[e] = drop_valid_q[e] && reason_q[e] != DROP_TCP_NO_CONN
          && head_upper[e] == drop_upper_q[e] && head_generation[e] == drop_generation_q[e];
    end
  end

  logic [Entries-1:0] writeback_ready;
  logic [Entries-1:0] release_ready;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      pop_ready[e] = waiting_q[e] != '0 && !pop_busy_q[e]
          && (phase_q[e] == PHASE_RESIDENT || phase_q[e] == PHASE_DROPPED
              || phase_q[e] == PHASE_DOOMED || (phase_q[e] == PHASE_ACL && head_shares[e]));
      // A flush lets dirty entries go without a write, since the walk follows
      writeback_ready[e] = !flushing && phase_q[e] == PHASE_RESIDENT && inflight_q[e] == '0
          && dirty_q[e]
          && !writeback_open[e] && !busy[e];
      release_ready[e] = inflight_q[e] == '0 && !busy[e] && !writeback_open[e]
          && !(attach_hold_q && attach_hold_entry_q == entry_t'(e))
          && !(join_now && hit_entry == entry_t'(e))
          && !(m1_lock_q && m1_lock_walk_q && hit && hit_entry == entry_t'(e))
          && (phase_q[e] == PHASE_DROPPED || phase_q[e] == PHASE_DOOMED
              || (phase_q[e] == PHASE_RESIDENT
                  && ((!dirty_q[e] && (short_of_entries || spilled[e])) || flushing)));
      lingering[e] = phase_q[e] == PHASE_RESIDENT && inflight_q[e] == '0 && waiting_q[e] == '0
          && !dirty_q[e] && !writeback_open[e] && !busy[e] && !release_ready[e]
          && !(attach_hold_q && attach_hold_entry_q == entry_t'(e));
    end
  end

  handle_bits_t offer_handle;

  vfw_miss_tracker_offer #(
      .ENTRIES   (Entries),
      .FRAME_BITS(FrameBits)
  ) u_offer (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (pop_ready),
      .head        (list_head),
      .offer_valid (pop_valid),
      .offer_entry (pop_entry),
      .offer_handle(offer_handle),
      .take        (pop_take)
  );

  assign pop_handle = handle_t'(offer_handle);

  always_comb begin
    pop_dropped          = phase_q[pop_entry] != PHASE_RESIDENT;
    pop_doomed           = phase_q[pop_entry] == PHASE_DOOMED;
    pop_reason           = reason_q[pop_entry];
    pop_first_upper      = drop_upper_q[pop_entry];
    pop_first_generation = drop_generation_q[pop_entry];
    pop_rule_valid       = drop_rule_valid_q[pop_entry];
    pop_rule             = drop_rule_q[pop_entry];
  end

  // The write-back is chosen a cycle ahead, so that the offer leaves from
  // flops. An entry ready then stays ready, unless an operation on it has
  // since entered the state stage, a frame has joined it or a flush has
  // begun, which the offer checks in its own cycle.
  logic                     writeback_found;
  entry_t                   writeback_pick;
  logic                     writeback_offer_q;
  entry_t                   writeback_entry_q;
  logic [     BankBits-1:0] writeback_bank_q;
  logic [BucketRowBits-1:0] writeback_row_q;
  logic [      WayBits-1:0] writeback_way_q;
  logic                     writeback_busy;

  always_comb begin
    writeback_found = 1'b0;
    writeback_pick  = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (writeback_ready[e]) begin
        writeback_found = 1'b1;
        writeback_pick  = entry_t'(e);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_offer_q <= 1'b0;
    end else begin
      writeback_offer_q <= writeback_found;
    end
  end

  always_ff @(posedge clk) begin
    writeback_entry_q <= writeback_pick;
    writeback_bank_q  <= bank_q[writeback_pick];
    writeback_row_q   <= row_q[writeback_pick];
    writeback_way_q   <= way_q[writeback_pick];
  end

  always_comb begin
    writeback_busy = cmd.valid && cmd.entry == writeback_entry_q;
    for (int k = 0; k < BusyPoints; k++) begin
      writeback_busy |= busy_valid[k] && busy_entry[k] == writeback_entry_q;
    end
  end

  assign writeback_valid = writeback_offer_q && !writeback_busy && !flushing
      && inflight_q[writeback_entry_q] == '0;
  assign writeback_entry = writeback_entry_q;
  assign writeback_bank  = writeback_bank_q;
  assign writeback_row   = writeback_row_q;
  assign writeback_way   = writeback_way_q;

  // ==========================================================================
  // Sweeper release
  // ==========================================================================

  // First frame to wait on the sweeper's entry, whose bucket places the
  // caller keeps for the read after the release
  assign waiter_first = append_now && phase_q[hit_entry] == PHASE_SWEEP
      && waiting_q[hit_entry] == '0;

  // The release waits for a cycle with no allocation, which would take the
  // read queue, and no frame joining the entry
  logic unlock_fire;
  logic unlock_waiting;

  assign unlock_ready   = !alloc_now && read_room && !(join_now && hit_entry == unlock_entry);
  assign unlock_fire    = unlock_valid && unlock_ready;
  assign unlock_waiting = waiting_q[unlock_entry] != '0;
  assign reread_valid   = unlock_fire && unlock_waiting && !unlock_revalidated;

  assign reread_handle  = handle_t'(list_head[unlock_entry]);

  // ==========================================================================
  // Entry updates
  // ==========================================================================

  // Joins, appends and pops of each entry, decided from the entry's own
  // state, so that the hit entry and the released entry only select
  logic               join_hit;
  logic [Entries-1:0] entry_joined;
  logic [Entries-1:0] entry_appended;
  logic [Entries-1:0] entry_popped;

  assign join_hit = m1_valid_q && !flushing && !m1_req_q.rec.fragment && hit;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_joined[e] = join_hit && hit_entry == entry_t'(e);
      entry_appended[e] = entry_joined[e]
          && !(phase_q[e] == PHASE_RESIDENT && waiting_q[e] == '0);
      entry_popped[e] = (cmd.valid && cmd.pop && cmd.entry == entry_t'(e))
          || (unlock_fire && !unlock_revalidated && unlock_entry == entry_t'(e)
              && waiting_q[e] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < Entries; e++) begin
        phase_q[e]           <= PHASE_FREE;
        drop_valid_q[e]      <= 1'b0;
        miss_held_q[e]       <= 1'b0;
        inflight_q[e]        <= '0;
        waiting_q[e]         <= '0;
        pop_busy_q[e]        <= 1'b0;
        dirty_q[e]           <= 1'b0;
        writeback_count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < Entries; e++) begin
        logic   popped;
        logic   appended;
        logic   finished;
        logic   issued;
        logic   acknowledged;
        count_t waiting;
        popped       = entry_popped[e];
        appended     = entry_appended[e];
        finished     = cmd.valid && cmd.done && cmd.entry == entry_t'(e);
        issued       = cmd.valid && cmd.writeback && cmd.entry == entry_t'(e);
        acknowledged = writeback_ack && writeback_ack_entry == entry_t'(e);
        waiting      = waiting_q[e];

        if (alloc_now && free_entry == entry_t'(e)) begin
          phase_q[e]           <= lock_grant ? PHASE_SWEEP : PHASE_READ;
          drop_valid_q[e]      <= 1'b0;
          miss_held_q[e]       <= !lock_grant;
          inflight_q[e]        <= count_t'(!lock_grant);
          waiting_q[e]         <= '0;
          pop_busy_q[e]        <= 1'b0;
          dirty_q[e]           <= 1'b0;
          writeback_count_q[e] <= '0;
        end else if (live[e]) begin
          inflight_q[e]        <= inflight_q[e] + count_t'(entry_joined[e]) - count_t'(finished);
          waiting_q[e]         <= waiting + count_t'(appended) - count_t'(popped);
          writeback_count_q[e] <= writeback_count_q[e] + 2'(issued) - 2'(acknowledged);
          if (pop_take && pop_entry == entry_t'(e)) begin
            pop_busy_q[e] <= 1'b1;
          end else if (popped) begin
            pop_busy_q[e] <= 1'b0;
          end
          if (cmd.valid && cmd.entry == entry_t'(e)) begin
            if (cmd.set_phase) begin
              phase_q[e] <= cmd.phase;
              if (cmd.phase == PHASE_DROPPED) drop_valid_q[e] <= 1'b1;
              if (cmd.phase == PHASE_RESIDENT) drop_valid_q[e] <= 1'b0;
            end
            if (cmd.resolved_hit) miss_held_q[e] <= 1'b0;
            if (cmd.clean || cmd.writeback) dirty_q[e] <= 1'b0;
            if (cmd.changed) dirty_q[e] <= 1'b1;
          end
          if (open_valid && open_entry == entry_t'(e)) begin
            phase_q[e] <= PHASE_ACL;
          end
          if (release_ready[e]) begin
            phase_q[e]     <= PHASE_FREE;
            miss_held_q[e] <= 1'b0;
          end
          if (lock_take && hit_entry == entry_t'(e)) begin
            phase_q[e] <= PHASE_SWEEP;
          end
          if (unlock_fire && unlock_entry == entry_t'(e)) begin
            if (!unlock_waiting) begin
              phase_q[e] <= PHASE_FREE;
            end else if (unlock_revalidated) begin
              phase_q[e] <= PHASE_DOOMED;
            end else begin
              phase_q[e] <= PHASE_READ;
            end
          end
        end
      end
    end
  end

  // Data fields need no reset
  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (alloc_now && free_entry == entry_t'(e)) begin
        port_q[e]             <= m1_req_q.handle.port;
        first_upper_q[e]      <= m1_req_q.upper;
        first_generation_q[e] <= m1_req_q.rec.generation;
        reason_q[e]           <= DROP_NONE;
      end else begin
        if (cmd.valid && cmd.entry == entry_t'(e)) begin
          if (cmd.set_first) begin
            first_upper_q[e]      <= cmd.first_upper;
            first_generation_q[e] <= cmd.first_generation;
          end
          if (cmd.set_phase && (cmd.phase == PHASE_DROPPED || cmd.phase == PHASE_DOOMED)) begin
            reason_q[e] <= cmd.drop_reason;
          end
          if (cmd.set_phase && cmd.phase == PHASE_DROPPED) begin
            drop_upper_q[e]      <= first_upper_q[e];
            drop_generation_q[e] <= first_generation_q[e];
            drop_rule_valid_q[e] <= cmd.drop_rule_valid;
            drop_rule_q[e]       <= cmd.drop_rule;
          end
          if (cmd.set_location) begin
            bank_q[e] <= cmd.bank;
            row_q[e]  <= cmd.row;
            way_q[e]  <= cmd.way;
          end
        end

        // The first waiting frame reads the buckets in place of the sweeper
        if (unlock_fire && unlock_entry == entry_t'(e)) begin
          if (unlock_revalidated) begin
            reason_q[e] <= DROP_REVALIDATED;
          end else begin
            first_upper_q[e]      <= head_upper[e];
            first_generation_q[e] <= head_generation[e];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  // Counted from the flops as a tree and registered. The allocation of the
  // cycle before is added, so that the cap holds for misses in adjacent
  // cycles.
  logic [Ports-1:0][Entries-1:0] held_by;
  logic [Ports-1:0][EntryBits:0] held_count_q;
  logic                          alloc_last_q;
  logic                          alloc_port_q;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int e = 0; e < Entries; e++) begin
        held_by[p][e] = miss_held_q[e] && port_q[e] == 1'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
      alloc_last_q <= 1'b0;
      alloc_port_q <= 1'b0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        held_count_q[p] <= (EntryBits + 1)'($countones(held_by[p]));
      end
      alloc_last_q <= match_alloc;
      alloc_port_q <= m1_req_q.handle.port;
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      miss_held_count[p] = held_count_q[p] + (EntryBits + 1)'(alloc_last_q && alloc_port_q == 1'(p));
    end
  end

  assign empty = live == '0;

  // Entries the sweeper holds, for the checks
  logic [Entries-1:0] phase_sweep;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      phase_sweep[e] = phase_q[e] == PHASE_SWEEP;
    end
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  logic unused_fields;

  // The state stage keeps the first frame's handle itself, and a sweeper
  // entry needs no slot place, since the sweeper writes its own slot
  assign unused_fields = ^{cmd.first, lock_req.bank, lock_req.row, lock_req.way, phase_sweep};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_sweeper_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(phase_sweep) <= 1)
  else $error("tracker: the sweeper holds two entries");

  a_lock_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(m1_valid_q && m1_lock_q))
  else $error("tracker: lock request and lookup compared in one cycle");

  a_unlock_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlock_valid |-> phase_q[unlock_entry] == PHASE_SWEEP)
  else $error("tracker: release of an entry the sweeper does not hold");

  a_sweeper_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd.valid && phase_q[cmd.entry] == PHASE_SWEEP))
  else $error("tracker: state stage changed an entry the sweeper holds");

  a_attach_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_taken |-> attach_hold_q && attach_taken_entry == attach_hold_entry_q
      && live[attach_taken_entry])
  else $error("tracker: attach order for an entry not answered as attached");

  a_attach_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_answer_valid && lock_answer.result == LOCK_ATTACH |-> !attach_hold_q)
  else $error("tracker: second attach answer before the first order");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> $onehot(
      {match_check, match_append, match_alloc, match_uncached, match_busy}
  ))
  else $error("tracker: lookup without exactly one outcome");

  a_cmd_live :
  assert property (@(posedge clk) disable iff (!rst_n) cmd.valid |-> live[cmd.entry])
  else $error("tracker: state stage changed a free entry");

  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.valid && cmd.done |-> inflight_q[cmd.entry] != '0)
  else $error("tracker: frame finished on an entry with none in flight");

  a_pop_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.valid && cmd.pop |-> waiting_q[cmd.entry] != '0)
  else $error("tracker: pop of an empty waiting list");

  a_open_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> phase_q[open_entry] == PHASE_READ
      && !(cmd.valid && cmd.entry == open_entry))
  else $error("tracker: miss sent to the ACL from an entry not reading its buckets");

  a_pop_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> pop_ready[pop_entry])
  else $error("tracker: pop offered for an entry that is not ready");

  a_entry_changes :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_joined == (join_now ? Entries'(1) << hit_entry : '0)
      && entry_appended == (append_now ? Entries'(1) << hit_entry : '0)
      && entry_popped == ((cmd.valid && cmd.pop ? Entries'(1) << cmd.entry : '0)
                          | (reread_valid ? Entries'(1) << unlock_entry : '0)))
  else $error("tracker: per-entry joins or pops differ from the selected ones");

  a_pop_take :
  assert property (@(posedge clk) disable iff (!rst_n) pop_take |-> pop_valid)
  else $error("tracker: pop taken with none offered");

  a_writeback_take :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_take |-> writeback_valid)
  else $error("tracker: write-back taken with none offered");

  a_writeback_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_valid |-> writeback_ready[writeback_entry]
      && bank_q[writeback_entry] == writeback_bank && row_q[writeback_entry] == writeback_row
      && way_q[writeback_entry] == writeback_way)
  else $error("tracker: write-back offered for entry %0d, which is not ready", writeback_entry);

  a_writeback_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      writeback_ack |-> writeback_open[writeback_ack_entry])
  else $error("tracker: write-back acknowledged that was not issued");

  // A write-back and the delete of a doom at most
  a_writeback_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.valid && cmd.writeback |-> writeback_count_q[cmd.entry] <= 2'd1)
  else $error("tracker: third write-back issued on entry %0d", cmd.entry);

  for (genvar e = 0; e < Entries; e++) begin : g_entry_check
    a_waiting_within_inflight :
    assert property (@(posedge clk) disable iff (!rst_n) live[e] |-> waiting_q[e] <= inflight_q[e])
    else $error("tracker: more waiting frames than frames in flight on entry %0d", e);

    a_no_release_pending_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_ready[e] && live[e] |-> !writeback_open[e])
    else $error("tracker: entry %0d released before its write-back was acknowledged", e);

    // Section 7.7, rule 6: a doomed entry only leaves, so its copy is never
    // resident or written back again after its delete
    a_doomed_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
        phase_q[e] == PHASE_DOOMED |=> phase_q[e] == PHASE_DOOMED || phase_q[e] == PHASE_FREE)
    else $error("tracker: doomed entry %0d made live again", e);
  end
`endif

endmodule
