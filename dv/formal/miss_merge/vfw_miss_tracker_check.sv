// ============================================================================
// vfw_miss_tracker_check.sv : one entry per key, merge lists lose nothing
// ============================================================================

module vfw_miss_tracker_check
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 64,
    parameter  int unsigned FRAME_BITS = 7,
    parameter  int unsigned KEY_BITS   = 1,
    parameter  int unsigned TAG_BITS   = 1,
    parameter  int unsigned SPILLS     = 1,
    parameter  int unsigned LOCK_WAIT  = 4,
    localparam int unsigned Frames     = 2 ** FRAME_BITS,
    localparam int unsigned EntryBits  = TrackerBits,
    localparam int unsigned BusyPoints = 2
) (
    input logic clk,
    input logic rst_n,

    input logic flushing,

    // Sweeper locks, releases and attach orders
    input logic                  lock_valid,
    input logic                  lock_ready,
    input logic [  KEY_BITS-1:0] lock_key,
    input logic                  lock_rsp_valid,
    input logic [           1:0] lock_rsp_result,
    input logic [ EntryBits-1:0] lock_rsp_entry,
    input logic                  m1_lock_q,
    input logic                  unlock_valid,
    input logic                  unlock_ready,
    input logic [ EntryBits-1:0] unlock_entry,
    input logic                  reread_valid,
    input logic                  attach_taken,
    input logic [ EntryBits-1:0] attach_taken_entry,
    input logic                  attach_hold_q,
    input logic [ EntryBits-1:0] attach_hold_entry_q,

    // Key reads of the bucket read stage
    input logic                  key_read,
    input logic [ EntryBits-1:0] key_read_entry,
    input logic                  key_read_done,
    input logic [  KEY_BITS-1:0] key_read_data,

    // Lookups and their match result
    input logic                  req_valid,
    input logic [FRAME_BITS-1:0] req_handle,
    input logic                  match_valid,
    input logic [  KEY_BITS-1:0] match_key,
    input logic [FRAME_BITS-1:0] match_handle,
    input logic                  match_fragment,
    input logic                  match_check,
    input logic                  match_append,
    input logic                  match_alloc,
    input logic                  match_uncached,
    input logic                  match_busy,
    input logic [ EntryBits-1:0] match_entry,

    // State stage
    input logic                                             cmd_valid,
    input logic             [ EntryBits-1:0]                cmd_entry,
    input logic                                             cmd_done,
    input logic                                             cmd_pop,
    input logic                                             cmd_set_phase,
    input vfw_entry_phase_e                                 cmd_phase,
    input logic                                             open_valid,
    input logic             [ EntryBits-1:0]                open_entry,
    input logic             [BusyPoints-1:0]                busy_valid,
    input logic             [BusyPoints-1:0][EntryBits-1:0] busy_entry,
    input logic                                             pop_valid,
    input logic             [ EntryBits-1:0]                pop_entry,
    input logic             [FRAME_BITS-1:0]                pop_handle,
    input logic                                             pop_take,
    input logic                                             writeback_valid,
    input logic                                             writeback_take,
    input logic                                             writeback_ack,
    input logic             [ EntryBits-1:0]                writeback_ack_entry,

    // Tracker state, tied to the shadow lists by the invariants below
    input logic             [   ENTRIES-1:0] live,
    input vfw_entry_phase_e                  phase_q           [ENTRIES],
    input logic             [  KEY_BITS-1:0] key_q             [ENTRIES],
    input logic             [  FRAME_BITS:0] inflight_q        [ENTRIES],
    input logic             [  FRAME_BITS:0] waiting_q         [ENTRIES],
    input logic             [FRAME_BITS-1:0] head_q            [ENTRIES],
    input logic             [FRAME_BITS-1:0] tail_q            [ENTRIES],
    input logic                              pop_busy_q        [ENTRIES],
    input logic                              writeback_q       [ENTRIES],
    input logic             [FRAME_BITS-1:0] link_q            [ Frames],
    input logic             [FRAME_BITS-1:0] second_q          [ENTRIES],
    input logic                              cmd_advance_q,
    input logic             [ EntryBits-1:0] cmd_advance_entry_q,
    input logic                              reread_advance_q,
    input logic             [ EntryBits-1:0] reread_advance_entry_q,
    input logic                              m1_valid_q,
    input logic             [  TAG_BITS-1:0] tag_q             [ENTRIES],
    input logic                              tagged_q          [ENTRIES],
    input logic             [    SPILLS-1:0] spill_valid_q,
    input logic             [ EntryBits-1:0] spill_entry_q     [ SPILLS],
    input logic             [  KEY_BITS-1:0] spill_key_q       [ SPILLS],
    input logic                              cand_valid_q,
    input logic             [ EntryBits-1:0] cand_q,
    input logic             [  TAG_BITS-1:0] stage_tag_q,
    input logic             [    SPILLS-1:0] spill_match_q,
    input logic                              m1_forward_q,
    input logic                              m1_forward_tag_q,
    input logic             [ EntryBits-1:0] m1_forward_entry_q,
    input logic             [  KEY_BITS-1:0] stored_key,
    input logic             [   ENTRIES-1:0] pop_ready,
    input logic             [ EntryBits-1:0] pop_next_q,
    input logic                              pop_valid_q
);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [FRAME_BITS-1:0] frame_t;
  typedef logic [FRAME_BITS:0] count_t;

  // The sweeper checks run in simulation and in the proof tasks that drive
  // the sweeper's ports
`ifdef MERGE_PROOF_SWEEP
`define VFW_SWEEP_CHECKS
`elsif FORMAL
`else
`define VFW_SWEEP_CHECKS
`endif

  // ==========================================================================
  // Tracked frame
  // ==========================================================================

  // The proof follows one frame handle that the solver picks and holds. The
  // simulation steps through the handles instead, moving on whenever the
  // followed one is outside the tracker.
  frame_t tracked;

`ifdef FORMAL
  always_ff @(posedge clk) begin
    tracked <= tracked;
  end
`else
  logic tracked_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked <= '0;
    end else if (tracked_idle) begin
      tracked <= tracked + 1'b1;
    end
  end
`endif

  // ==========================================================================
  // Shadow merge lists
  // ==========================================================================

  // Each frame handle is either outside the lists or at one position of one
  // entry's list, with the handles ahead of it and behind it. Per entry:
  // list length, first and last handle, a pop taken and not yet committed,
  // and the frames the state stage holds. The arrays are packed because the
  // proof front end reads no unpacked array inside an assertion.
  logic   [ Frames-1:0] listed_q;
  logic   [ Frames-1:0] taken_q;
  entry_t [ Frames-1:0] place_q;
  count_t [ Frames-1:0] position_q;
  frame_t [ Frames-1:0] ahead_q;
  frame_t [ Frames-1:0] behind_q;

  count_t [ENTRIES-1:0] length_q;
  frame_t [ENTRIES-1:0] first_q;
  frame_t [ENTRIES-1:0] last_q;
  logic   [ENTRIES-1:0] popping_q;
  count_t [ENTRIES-1:0] held_q;

  logic                 append_now;
  logic                 commit_now;

  logic   [ENTRIES-1:0] leaves;

  assign append_now = match_valid && match_append;
  assign commit_now = cmd_valid && cmd_pop;

  // A head leaves its list on a committed pop, or on a release of the
  // sweeper's entry, which sends it to read the buckets again
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      leaves[e] = (commit_now && cmd_entry == entry_t'(e))
          || (reread_valid && unlock_entry == entry_t'(e));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q  <= '0;
      taken_q   <= '0;
      length_q  <= '0;
      popping_q <= '0;
      held_q    <= '0;
    end else begin
      // Frames already listed move up on a commit of their entry
      for (int f = 0; f < Frames; f++) begin
        if (listed_q[f] && pop_take && pop_entry == place_q[f] && position_q[f] == '0) begin
          taken_q[f] <= 1'b1;
        end
        if (listed_q[f] && leaves[place_q[f]]) begin
          if (position_q[f] == '0) begin
            listed_q[f] <= 1'b0;
            taken_q[f]  <= 1'b0;
          end else begin
            position_q[f] <= position_q[f] - 1'b1;
          end
        end
      end

      // Joining frame goes behind the last one
      if (append_now) begin
        listed_q[match_handle] <= 1'b1;
        taken_q[match_handle] <= 1'b0;
        place_q[match_handle] <= match_entry;
        ahead_q[match_handle] <= last_q[match_entry];
        position_q[match_handle] <= length_q[match_entry]
            - count_t'(leaves[match_entry]);
        if (length_q[match_entry] != '0) begin
          behind_q[last_q[match_entry]] <= match_handle;
        end
      end

      for (int e = 0; e < ENTRIES; e++) begin
        logic appended;
        logic committed;
        logic joined;
        appended = append_now && match_entry == entry_t'(e);
        committed = leaves[e];
        joined = match_valid && (match_alloc || match_check) && match_entry == entry_t'(e);

        length_q[e] <= length_q[e] + count_t'(appended) - count_t'(committed);
        if (appended) begin
          last_q[e] <= match_handle;
        end
        if (appended && length_q[e] == count_t'(committed)) begin
          first_q[e] <= match_handle;
        end else if (committed) begin
          first_q[e] <= behind_q[first_q[e]];
        end
        if (pop_take && pop_entry == entry_t'(e)) begin
          popping_q[e] <= 1'b1;
        end else if (committed) begin
          popping_q[e] <= 1'b0;
        end
        held_q[e] <= held_q[e] + count_t'(joined) + count_t'(committed)
            - count_t'(cmd_valid && cmd_done && cmd_entry == entry_t'(e));
      end
    end
  end

  // ==========================================================================
  // Derived terms
  // ==========================================================================

  // Frames of the tracked handle found by walking each entry's list in the
  // design from its head
  count_t [ENTRIES-1:0] found;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      frame_t step;
      found[e] = '0;
      step     = head_q[e];
      for (int p = 0; p < Frames; p++) begin
        if (live[e] && count_t'(p) < waiting_q[e] && step == tracked) begin
          found[e] = found[e] + 1'b1;
        end
        step = link_q[step];
      end
    end
  end

  logic   tracked_listed;
  logic   tracked_taken;
  entry_t tracked_place;
  count_t tracked_position;
  count_t found_total;

  assign tracked_listed   = listed_q[tracked];
  assign tracked_taken    = taken_q[tracked];
  assign tracked_place    = place_q[tracked];
  assign tracked_position = position_q[tracked];

  // Frames in the lists or held by the state stage, over all entries
  int unsigned in_tracker;

  always_comb begin
    in_tracker = 32'(m1_valid_q);
    for (int e = 0; e < ENTRIES; e++) begin
      in_tracker += 32'(held_q[e]) + 32'(length_q[e]);
    end
  end

  always_comb begin
    found_total = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      found_total = found_total + found[e];
    end
  end

`ifndef FORMAL
  assign tracked_idle = !tracked_listed && !(req_valid && req_handle == tracked)
      && !(m1_valid_q && match_handle == tracked);
`endif

  // Entry allocated in the cycle before, for a later frame of the same key
  logic alloc_last_q;
  entry_t alloc_entry_q;
  logic [KEY_BITS-1:0] alloc_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_last_q <= 1'b0;
    end else begin
      alloc_last_q <= match_valid && match_alloc;
    end
  end

  always_ff @(posedge clk) begin
    alloc_entry_q <= match_entry;
    alloc_key_q   <= match_key;
  end

  // Entry state goes in as arguments, so that an assertion samples it
  typedef logic [KEY_BITS-1:0] key_array_t[ENTRIES];

  function automatic logic key_shared(input logic [ENTRIES-1:0] valid, input key_array_t keys);
    logic shared;
    shared = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        shared |= valid[e] && valid[f] && keys[e] == keys[f];
      end
    end
    return shared;
  endfunction

  function automatic logic key_live(input logic [ENTRIES-1:0] valid, input key_array_t keys,
                                    input logic [KEY_BITS-1:0] key);
    logic taken;
    taken = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      taken |= valid[e] && keys[e] == key;
    end
    return taken;
  endfunction

  function automatic logic in_range(input entry_t entry);
    return 32'(entry) < ENTRIES;
  endfunction

  // Tag of a key as the harness folds it: key bit j lands on tag bit
  // (j + 7 * chunk) modulo the tag width, where chunk is j over the tag
  // width
  typedef logic [TAG_BITS-1:0] tag_t;

  function automatic tag_t tag_of(input logic [KEY_BITS-1:0] key);
    tag_t tag;
    tag = '0;
    for (int j = 0; j < KEY_BITS; j++) begin
      tag[(j%TAG_BITS+7*(j/TAG_BITS))%TAG_BITS] ^= key[j];
    end
    return tag;
  endfunction

  typedef tag_t tag_array_t[ENTRIES];
  typedef logic flag_array_t[ENTRIES];

  function automatic logic tag_shared(input logic [ENTRIES-1:0] valid, input flag_array_t has_tag,
                                      input tag_array_t tags);
    logic shared;
    shared = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        shared |= valid[e] && has_tag[e] && valid[f] && has_tag[f] && tags[e] == tags[f];
      end
    end
    return shared;
  endfunction

  // Spill slot in use for an entry
  function automatic logic spilled(input logic [SPILLS-1:0] valid, input entry_t slot_entry[SPILLS],
                                   input logic [ENTRIES-1:0] entry_live, input entry_t entry);
    logic found;
    found = 1'b0;
    for (int s = 0; s < SPILLS; s++) begin
      found |= valid[s] && slot_entry[s] == entry && entry_live[entry];
    end
    return found;
  endfunction

  // ==========================================================================
  // Sweeper side
  // ==========================================================================

  // The checker keeps its own record of what the sweeper was answered: a
  // lock in the compare, the entry granted to it, the entry answered as
  // attached, and the key of every entry as allocated
  typedef logic [3:0] wait_t;

  logic                               lock_fire;
  logic                               lock_out_q;
  logic                               lock_hold_q;
  logic   [KEY_BITS-1:0]              lock_hold_key_q;
  wait_t                              lock_wait_q;
  wait_t                              lock_age_q;
  logic                               granted;
  logic                               attached;
  logic                               swept_valid_q;
  entry_t                             swept_entry_q;
  logic   [KEY_BITS-1:0]              swept_key_q;
  logic                               attach_valid_q;
  entry_t                             attach_entry_q;
  logic   [KEY_BITS-1:0]              attach_key_q;
  logic                               unlock_hold_q;
  entry_t                             unlock_hold_entry_q;
  logic                               unlock_fire;
  logic                               key_read_q;
  entry_t                             key_read_entry_q;
  logic   [KEY_BITS-1:0]              key_read_key_q;
  logic   [ ENTRIES-1:0][KEY_BITS-1:0] entry_key_q;

  logic [ENTRIES-1:0] phase_sweep;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      phase_sweep[e] = phase_q[e] == PHASE_SWEEP;
    end
  end

  assign lock_fire   = lock_valid && lock_ready;
  assign granted     = lock_rsp_valid && lock_rsp_result == 2'(LOCK_GRANTED);
  assign attached    = lock_rsp_valid && lock_rsp_result == 2'(LOCK_ATTACH);
  assign unlock_fire = unlock_valid && unlock_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_out_q     <= 1'b0;
      lock_hold_q    <= 1'b0;
      lock_wait_q    <= '0;
      lock_age_q     <= '0;
      swept_valid_q  <= 1'b0;
      attach_valid_q <= 1'b0;
      unlock_hold_q  <= 1'b0;
      key_read_q     <= 1'b0;
    end else begin
      lock_out_q    <= lock_fire || (lock_out_q && !lock_rsp_valid);
      lock_hold_q   <= lock_valid && !lock_ready;
      lock_wait_q   <= (lock_valid && !lock_ready && lock_wait_q != '1) ? lock_wait_q + 1'b1
          : ((lock_valid && !lock_ready) ? lock_wait_q : '0);
      lock_age_q    <= ((lock_valid || lock_out_q) && !lock_rsp_valid && lock_age_q != '1)
          ? lock_age_q + 1'b1 : (((lock_valid || lock_out_q) && !lock_rsp_valid) ? lock_age_q : '0);
      unlock_hold_q <= unlock_valid && !unlock_ready;
      key_read_q    <= key_read;
      if (granted) begin
        swept_valid_q <= 1'b1;
      end else if (unlock_fire) begin
        swept_valid_q <= 1'b0;
      end
      if (attached) begin
        attach_valid_q <= 1'b1;
      end else if (attach_taken) begin
        attach_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lock_valid) begin
      lock_hold_key_q <= lock_key;
    end
    if (granted) begin
      swept_entry_q <= lock_rsp_entry;
      swept_key_q   <= match_key;
    end
    if (attached) begin
      attach_entry_q <= lock_rsp_entry;
      attach_key_q   <= match_key;
    end
    if (unlock_valid) begin
      unlock_hold_entry_q <= unlock_entry;
    end
    if (key_read) begin
      key_read_entry_q <= key_read_entry;
      key_read_key_q   <= entry_key_q[key_read_entry];
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if ((match_valid && match_alloc && match_entry == entry_t'(e))
          || (granted && !live[e] && lock_rsp_entry == entry_t'(e))) begin
        entry_key_q[e] <= match_key;
      end
    end
  end

  // Contract of the sweeper and the key pipeline's lock slot
  logic lock_legal;
  logic lock_stable_legal;
  logic lock_slot_legal;
  logic unlock_legal;
  logic attach_legal;
  logic key_read_legal;

  // One lock at a time, never while the sweeper holds an entry or waits to
  // order an attach
  assign lock_legal = !lock_valid || (!lock_out_q && !swept_valid_q && !attach_valid_q);

  // A lock that is not taken stays, with its key
  assign lock_stable_legal = !lock_hold_q || (lock_valid && lock_key == lock_hold_key_q);

  // Lookups leave the lock a cycle within LOCK_WAIT cycles
  assign lock_slot_legal = !(lock_valid && 32'(lock_wait_q) >= LOCK_WAIT && req_valid);

  // A release names the entry granted to the sweeper, and stays until taken
  assign unlock_legal = (!unlock_valid || (swept_valid_q && unlock_entry == swept_entry_q))
      && (!unlock_hold_q || (unlock_valid && unlock_entry == unlock_hold_entry_q));

  // An attach order names the entry of the attach answer before it
  assign attach_legal = !attach_taken || (attach_valid_q && attach_taken_entry == attach_entry_q);

  // A bucket read fetches the key of an entry reading its buckets
  assign key_read_legal = !key_read || (in_range(
      key_read_entry
  ) && phase_q[key_read_entry] == PHASE_READ);

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Each term is the state stage's or the key pipeline's side of a port.
  // The proof assumes them and the simulation checks them.
  logic cmd_legal;
  logic done_legal;
  logic pop_commit_legal;
  logic phase_legal;
  logic open_legal;
  logic busy_legal;
  logic take_legal;
  logic writeback_legal;
  logic req_legal;
  logic acl_phase_legal;

  // Commands name a live entry of the configured range that the sweeper
  // does not hold
  assign cmd_legal = !cmd_valid
      || (in_range(cmd_entry) && live[cmd_entry] && phase_q[cmd_entry] != PHASE_SWEEP);

  // A finished frame is one the state stage holds, or the one it pops
  assign done_legal = !(cmd_valid && cmd_done) || held_q[cmd_entry] != '0 || cmd_pop;

  // A pop is committed once for each pop taken
  assign pop_commit_legal = !(cmd_valid && cmd_pop) || popping_q[cmd_entry];

  // The state stage moves an entry between its resolved phases only
  assign phase_legal = !(cmd_valid && cmd_set_phase)
      || cmd_phase inside {PHASE_ACL, PHASE_RESIDENT, PHASE_DROPPED, PHASE_DOOMED};

  // A miss goes to the ACL from an entry still reading its buckets
  assign open_legal = !open_valid || (in_range(
      open_entry
  ) && phase_q[open_entry] == PHASE_READ && !(cmd_valid && cmd_entry == open_entry));

  assign busy_legal = (!busy_valid[0] || in_range(
      busy_entry[0]
  )) && (!busy_valid[1] || in_range(
      busy_entry[1]
  ));

  // Only an entry with no pop to offer goes back to the ACL (a checked frame
  // of an entry with an empty list, a popped frame, a bucket result)
  assign acl_phase_legal = !(cmd_valid && cmd_set_phase && cmd_phase == PHASE_ACL && in_range(
      cmd_entry
  ) && pop_ready[cmd_entry]);

  // Offers are taken only while they are made
  assign take_legal = (!pop_take || pop_valid) && (!writeback_take || writeback_valid);

  // The bank acknowledges only an issued write-back
  assign writeback_legal = !writeback_ack || (in_range(
      writeback_ack_entry
  ) && writeback_q[writeback_ack_entry]);

  // A handle comes back only once its frame has left the lists and the
  // compare stages, and no more frames are in the tracker than handles
  assign req_legal = !req_valid
      || (!listed_q[req_handle] && !(m1_valid_q && match_handle == req_handle)
          && in_tracker < Frames);

`ifdef FORMAL
  e_cmd :
  assume property (@(posedge clk) !rst_n || cmd_legal);

  e_done :
  assume property (@(posedge clk) !rst_n || done_legal);

  e_pop_commit :
  assume property (@(posedge clk) !rst_n || pop_commit_legal);

  e_phase :
  assume property (@(posedge clk) !rst_n || phase_legal);

  e_open :
  assume property (@(posedge clk) !rst_n || open_legal);

  e_acl_phase :
  assume property (@(posedge clk) !rst_n || acl_phase_legal);

  e_busy :
  assume property (@(posedge clk) !rst_n || busy_legal);

  e_take :
  assume property (@(posedge clk) !rst_n || take_legal);

  e_writeback :
  assume property (@(posedge clk) !rst_n || writeback_legal);

  e_req :
  assume property (@(posedge clk) !rst_n || req_legal);

  e_lock :
  assume property (@(posedge clk) !rst_n || lock_legal);

  e_lock_stable :
  assume property (@(posedge clk) !rst_n || lock_stable_legal);

  e_lock_slot :
  assume property (@(posedge clk) !rst_n || lock_slot_legal);

  e_unlock :
  assume property (@(posedge clk) !rst_n || unlock_legal);

  e_attach :
  assume property (@(posedge clk) !rst_n || attach_legal);

  e_key_read :
  assume property (@(posedge clk) !rst_n || key_read_legal);

  // The sweeper and the bucket read stage are held in the same reset
  e_reset_quiet :
  assume property (@(posedge clk) rst_n || !(lock_valid || unlock_valid || attach_taken || key_read));

  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end
`else
  e_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_legal);

  e_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_legal);

  e_pop_commit :
  assert property (@(posedge clk) disable iff (!rst_n) pop_commit_legal);

  e_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_legal);

  e_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_legal);

  e_acl_phase :
  assert property (@(posedge clk) disable iff (!rst_n) acl_phase_legal);

  e_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy_legal);

  e_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_legal);

  e_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_legal);

  e_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_legal);

  e_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lock_legal);

  e_lock_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lock_stable_legal);

  e_lock_slot :
  assert property (@(posedge clk) disable iff (!rst_n) lock_slot_legal);

  e_unlock :
  assert property (@(posedge clk) disable iff (!rst_n) unlock_legal);

  e_attach :
  assert property (@(posedge clk) disable iff (!rst_n) attach_legal);

  e_key_read :
  assert property (@(posedge clk) disable iff (!rst_n) key_read_legal);
`endif

  // ==========================================================================
  // Properties for the proof
  // ==========================================================================

`ifdef FORMAL
`ifndef MERGE_PROOF_SWEEP
  // The tasks that tie off the sweeper's ports see no lock, attach or
  // sweeper entry, which the induction needs stated
  p_sweep_quiet :
  assert property (@(posedge clk) !rst_n || (!m1_lock_q && !attach_hold_q && phase_sweep == '0));
`endif
`endif

`ifdef VFW_SWEEP_CHECKS
  // Sweeper entries. The entry granted to the sweeper stays its own until
  // the release, and no lookup takes it or its key.
  p_swept_held :
  assert property (@(posedge clk) !rst_n || !swept_valid_q || (in_range(
      swept_entry_q
  ) && live[swept_entry_q] && phase_q[swept_entry_q] == PHASE_SWEEP
      && key_q[swept_entry_q] == swept_key_q));

  p_swept_kept :
  assert property (@(posedge clk) !rst_n || !swept_valid_q || !match_valid
      || !((match_alloc && (match_entry == swept_entry_q || match_key == swept_key_q))
           || (match_check && match_entry == swept_entry_q)));

  p_grant_fresh :
  assert property (@(posedge clk) !rst_n || !granted || (in_range(
      lock_rsp_entry
  ) && ((!live[lock_rsp_entry] && !key_live(
      live, key_q, match_key
  )) || (live[lock_rsp_entry] && phase_q[lock_rsp_entry] == PHASE_RESIDENT
         && key_q[lock_rsp_entry] == match_key))));

  p_attach_resident :
  assert property (@(posedge clk) !rst_n || !attached || (in_range(
      lock_rsp_entry
  ) && live[lock_rsp_entry] && phase_q[lock_rsp_entry] == PHASE_RESIDENT
      && key_q[lock_rsp_entry] == match_key));

  // Releases and attach orders
  p_unlock_held :
  assert property (@(posedge clk) !rst_n || !unlock_valid || phase_q[unlock_entry] == PHASE_SWEEP);

  p_attach_kept :
  assert property (@(posedge clk) !rst_n || !attach_valid_q || (in_range(
      attach_entry_q
  ) && live[attach_entry_q] && key_q[attach_entry_q] == attach_key_q));

  // Locks and lookups take the compare in different cycles
  p_lock_apart :
  assert property (@(posedge clk) !rst_n || (!(m1_valid_q && m1_lock_q) && !(lock_fire && req_valid)));

  // A lock is answered at most LOCK_WAIT + 1 cycles after it is presented
  p_lock_answer :
  assert property (@(posedge clk) !rst_n || 32'(lock_age_q) <= LOCK_WAIT + 1);

  // A bucket read's key fetch is answered unless the compare of its cycle
  // read a candidate, and an answer returns the key of the entry it names,
  // which is still live with that key
  p_key_read :
  assert property (@(posedge clk) !rst_n || !key_read_done || (key_read_q
      && key_read_data == key_read_key_q && live[key_read_entry_q]
      && key_q[key_read_entry_q] == key_read_key_q));

  p_key_read_answered :
  assert property (@(posedge clk) !rst_n || !key_read_q || key_read_done
      || ((m1_valid_q || m1_lock_q) && cand_valid_q));
`endif

  // One entry per key, and a frame one cycle behind the allocation of its
  // key joins that entry

  p_key_unique :
  assert property (@(posedge clk) !rst_n || !key_shared(live, key_q));

  p_alloc_fresh :
  assert property (@(posedge clk) !rst_n || !(match_valid && match_alloc) || !key_live(
      live, key_q, match_key
  ));

  // A frame joins only the entry that holds its own key
  p_join_own_key :
  assert property (@(posedge clk) !rst_n || !match_valid || !(match_check || match_append)
      || (in_range(match_entry) && live[match_entry] && key_q[match_entry] == match_key));

  p_next_cycle_joins :
  assert property (@(posedge clk) !rst_n
      || !(alloc_last_q && match_valid && !match_fragment && !flushing
           && match_key == alloc_key_q)
      || ((match_check || match_append) && match_entry == alloc_entry_q));

  // Every lookup leaves the compare stages by exactly one way
  p_one_outcome :
  assert property (@(posedge clk) !rst_n || !match_valid || $countones(
      {match_check, match_append, match_alloc, match_uncached, match_busy}
  ) == 1);

  // A resolved entry with frames waiting and no pop under way offers one
  for (genvar e = 0; e < ENTRIES; e++) begin : g_offer
    p_offered :
    assert property (@(posedge clk) !rst_n
        || !(waiting_q[e] != '0 && !pop_busy_q[e]
             && phase_q[e] inside {PHASE_RESIDENT, PHASE_DROPPED, PHASE_DOOMED})
        || pop_ready[e]);
  end

  // The offer is chosen a cycle ahead from the entries that were ready and
  // not taken, and is never stale when it is made
  logic [ENTRIES-1:0] ready_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_prev_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        ready_prev_q[e] <= pop_ready[e] && !(pop_take && pop_entry == entry_t'(e));
      end
    end
  end

  // Pops of other entries taken while an entry stays ready
  typedef logic [7:0] passed_t;

  passed_t [ENTRIES-1:0] passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!pop_ready[e] || (pop_take && pop_entry == entry_t'(e))) begin
          passed_q[e] <= '0;
        end else if (pop_take) begin
          passed_q[e] <= passed_q[e] + 1'b1;
        end
      end
    end
  end

  // Round-robin distance from the pointer to an entry
  function automatic passed_t distance(input entry_t from, input int unsigned to);
    return (32'(from) <= to) ? passed_t'(to - 32'(from)) : passed_t'(to + ENTRIES - 32'(from));
  endfunction

  // The key proof leaves out the pop offers and the lists
`ifndef MERGE_PROOF_KEYS
  p_offer_any :
  assert property (@(posedge clk) !rst_n || ready_prev_q == '0 || pop_valid);

  p_offer_ready :
  assert property (@(posedge clk) !rst_n || !pop_valid || (in_range(
      pop_entry
  ) && pop_ready[pop_entry]));

  // A ready entry is passed over by at most ENTRIES - 1 pops
  for (genvar e = 0; e < ENTRIES; e++) begin : g_fair
    p_pop_fair :
    assert property (@(posedge clk) !rst_n || !pop_ready[e]
        || !(pop_take && pop_entry != entry_t'(e)) || 32'(passed_q[e]) < ENTRIES - 1);
  end

  // The tracked frame sits in exactly one list exactly once while listed,
  // and in none otherwise. The walk along the lists is too deep for the
  // induction, which proves the pointer form below instead.
`ifndef MERGE_PROOF_LISTS
  p_tracked_once :
  assert property (@(posedge clk) !rst_n
      || found_total == count_t'(tracked_listed)
      && (!tracked_listed || found[tracked_place] == count_t'(1)));
`endif

  // Every head, tail and link of a list that names the tracked frame is its
  // one place in the shadow lists
  for (genvar e = 0; e < ENTRIES; e++) begin : g_tracked_ends

    p_tracked_head :
    assert property (@(posedge clk) !rst_n || !live[e] || waiting_q[e] == '0
        || head_q[e] != tracked
        || (tracked_listed && tracked_place == entry_t'(e) && tracked_position == '0));

    p_tracked_tail :
    assert property (@(posedge clk) !rst_n || !live[e] || waiting_q[e] == '0
        || tail_q[e] != tracked
        || (tracked_listed && tracked_place == entry_t'(e)
            && tracked_position == waiting_q[e] - 1'b1));

  end

  for (genvar f = 0; f < Frames; f++) begin : g_tracked_links

    p_tracked_link :
    assert property (@(posedge clk) !rst_n || !listed_q[f]
        || position_q[f] + 1'b1 >= waiting_q[place_q[f]] || link_q[f] != tracked
        || (tracked_listed && tracked_place == place_q[f] && ahead_q[tracked] == frame_t'(f)));

  end

  // Its entry stays live and keeps it until the pop is committed
  p_tracked_kept :
  assert property (@(posedge clk) !rst_n || !tracked_listed
      || (live[tracked_place] && tracked_position < waiting_q[tracked_place]));

  // It is handed out only from the head of its own list, in merge order
  p_tracked_pop :
  assert property (@(posedge clk) !rst_n || !(pop_take && pop_handle == tracked)
      || (tracked_listed && !tracked_taken && pop_entry == tracked_place
          && tracked_position == '0));

  p_head_pop :
  assert property (@(posedge clk) !rst_n
      || !(pop_take && tracked_listed && pop_entry == tracked_place && tracked_position == '0)
      || pop_handle == tracked);

  // Every frame of an entry is in its list or held by the state stage
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry

    p_accounted :
    assert property (@(posedge clk) !rst_n || !live[e]
        || inflight_q[e] == held_q[e] + waiting_q[e]);

    p_released_empty :
    assert property (@(posedge clk) !rst_n || live[e]
        || (held_q[e] == '0 && length_q[e] == '0 && !popping_q[e]));

  end
`endif

  // ==========================================================================
  // Invariants
  // ==========================================================================

  // A run from reset may leave them out, so that it stops at a property
`ifndef MERGE_PROOF_NO_INVARIANTS
  // Tags of the live entries, spill slots, and the compare stage results
  // against the entries as they are now
  i_tag_unique :
  assert property (@(posedge clk) !rst_n || !tag_shared(live, tagged_q, tag_q));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_compare

`ifdef FORMAL
    // The harness's fold stands for the keyed hashes of the key pipeline.
    // In simulation the tracker's own a_key_tag checks that a key keeps the
    // tag of its entry.
    i_tag :
    assert property (@(posedge clk) !rst_n || !live[e] || !tagged_q[e]
        || tag_q[e] == tag_of(key_q[e]));
`endif

    i_untagged_spilled :
    assert property (@(posedge clk) !rst_n || !live[e] || tagged_q[e]
        || spilled(spill_valid_q, spill_entry_q, live, entry_t'(e)));

    i_candidate :
    assert property (@(posedge clk) !rst_n || !m1_valid_q || match_fragment || !live[e]
        || !tagged_q[e] || tag_q[e] != stage_tag_q
        || (cand_valid_q && cand_q == entry_t'(e))
        || ((m1_forward_q || m1_forward_tag_q) && m1_forward_entry_q == entry_t'(e)));

  end

  for (genvar s = 0; s < SPILLS; s++) begin : g_spill

    i_spill :
    assert property (@(posedge clk) !rst_n || !spill_valid_q[s] || !in_range(
        spill_entry_q[s]
    ) || !live[spill_entry_q[s]] || (!tagged_q[spill_entry_q[s]]
        && spill_key_q[s] == key_q[spill_entry_q[s]]));

    i_spill_range :
    assert property (@(posedge clk) !rst_n || !spill_valid_q[s] || in_range(spill_entry_q[s]));

    for (genvar t = s + 1; t < SPILLS; t++) begin : g_pair
      i_spill_apart :
      assert property (@(posedge clk) !rst_n || !spill_valid_q[s] || !spill_valid_q[t]
          || spill_entry_q[s] != spill_entry_q[t] || !live[spill_entry_q[s]]);
    end

    i_spill_match :
    assert property (@(posedge clk) !rst_n || !m1_valid_q || match_fragment
        || !spill_valid_q[s] || !live[spill_entry_q[s]] || spill_key_q[s] != match_key
        || spill_match_q[s] || (m1_forward_q && m1_forward_entry_q == spill_entry_q[s]));

    i_spill_match_stale :
    assert property (@(posedge clk) !rst_n || !m1_valid_q || !spill_match_q[s]
        || !live[spill_entry_q[s]] || (spill_valid_q[s] && spill_key_q[s] == match_key));

  end

`ifdef FORMAL
  i_stage_tag :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || stage_tag_q == tag_of(match_key));
`endif

  i_candidate_range :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || !cand_valid_q || in_range(cand_q));

  i_key_read :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || match_fragment || !cand_valid_q
      || !live[cand_q] || stored_key == key_q[cand_q]);

  i_forward :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || !m1_forward_q || (in_range(
      m1_forward_entry_q
  ) && live[m1_forward_entry_q] && key_q[m1_forward_entry_q] == match_key && !match_fragment));

  i_forward_tag :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || !m1_forward_tag_q || (in_range(
      m1_forward_entry_q
  ) && !match_fragment));

`ifdef VFW_SWEEP_CHECKS
  // Sweeper record against the tracker
  i_lock_out :
  assert property (@(posedge clk) !rst_n || lock_out_q == m1_lock_q);

  i_lock_wait :
  assert property (@(posedge clk) !rst_n || 32'(lock_wait_q) <= LOCK_WAIT);

  i_lock_age :
  assert property (@(posedge clk) !rst_n || (lock_hold_q ? lock_age_q == lock_wait_q
      : (lock_out_q ? 32'(lock_age_q) <= LOCK_WAIT + 1 : lock_age_q == '0)));

  i_attach_hold :
  assert property (@(posedge clk) !rst_n || attach_valid_q == attach_hold_q);

  i_attach_entry :
  assert property (@(posedge clk) !rst_n || !attach_valid_q || attach_entry_q == attach_hold_entry_q);

  i_one_sweeper :
  assert property (@(posedge clk) !rst_n || (swept_valid_q ? $countones(
      phase_sweep
  ) == 1 : phase_sweep == '0));

  i_sweeper_alone :
  assert property (@(posedge clk) !rst_n || !lock_out_q || (!swept_valid_q && !attach_valid_q));

  i_sweeper_one :
  assert property (@(posedge clk) !rst_n || !(swept_valid_q && attach_valid_q));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_key
    i_entry_key :
    assert property (@(posedge clk) !rst_n || !live[e] || entry_key_q[e] == key_q[e]);
  end
`endif

  // Shadow lists against the design's
`ifndef MERGE_PROOF_KEYS
  i_pop_next :
  assert property (@(posedge clk) !rst_n || in_range(pop_next_q));

  i_offer_prev :
  assert property (@(posedge clk) !rst_n || !pop_valid_q || (in_range(
      pop_entry
  ) && ready_prev_q[pop_entry]));

  for (genvar e = 0; e < ENTRIES; e++) begin : g_fair_step
    i_passed_fresh :
    assert property (@(posedge clk) !rst_n || ready_prev_q[e] || passed_q[e] == '0);

    i_offer_order :
    assert property (@(posedge clk) !rst_n || !(pop_valid_q && ready_prev_q[e]) || distance(
        pop_next_q, 32'(pop_entry)
    ) <= distance(
        pop_next_q, e
    ));

    i_pop_fair :
    assert property (@(posedge clk) !rst_n || !pop_ready[e] || 32'(passed_q[e]) + 32'(distance(
        pop_next_q, e
    )) <= ENTRIES - 1);
  end

  i_in_tracker :
  assert property (@(posedge clk) !rst_n || in_tracker <= Frames);

  // The offer's handle is the head of its entry, chosen a cycle ahead
  i_offer_handle :
  assert property (@(posedge clk) !rst_n || !pop_valid || pop_handle == head_q[pop_entry]);

  i_compared_unlisted :
  assert property (@(posedge clk) !rst_n || !m1_valid_q || !listed_q[match_handle]);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_list

    i_length :
    assert property (@(posedge clk) !rst_n
        || length_q[e] == (live[e] ? waiting_q[e] : count_t'(0)));

    i_popping :
    assert property (@(posedge clk) !rst_n || !live[e] || popping_q[e] == pop_busy_q[e]);

    i_last :
    assert property (@(posedge clk) !rst_n || length_q[e] == '0
        || (tail_q[e] == last_q[e] && listed_q[last_q[e]] && place_q[last_q[e]] == entry_t'(e)
            && position_q[last_q[e]] == length_q[e] - 1'b1));

    i_popping_listed :
    assert property (@(posedge clk) !rst_n || !popping_q[e] || length_q[e] != '0);

    i_first :
    assert property (@(posedge clk) !rst_n || length_q[e] == '0
        || (head_q[e] == first_q[e] && listed_q[first_q[e]]
            && place_q[first_q[e]] == entry_t'(e) && position_q[first_q[e]] == '0));

    // The tracker's copy of the second frame is the head's link, except in
    // the cycle after a pop, when it still names the frame that moved to
    // the head, and no pop of the list follows in that cycle
    i_second :
    assert property (@(posedge clk) !rst_n || length_q[e] < count_t'(2)
        || ((cmd_advance_q && cmd_advance_entry_q == entry_t'(e))
            || (reread_advance_q && reread_advance_entry_q == entry_t'(e))
            ? second_q[e] == head_q[e] : second_q[e] == link_q[head_q[e]]));

    i_second_apart :
    assert property (@(posedge clk) !rst_n || !live[e] || !((cmd_advance_q
        && cmd_advance_entry_q == entry_t'(e)) || (reread_advance_q
        && reread_advance_entry_q == entry_t'(e))) || !pop_busy_q[e]);

  end

  for (genvar f = 0; f < Frames; f++) begin : g_frame

    i_place :
    assert property (@(posedge clk) !rst_n || !listed_q[f] || (in_range(
        place_q[f]
    ) && position_q[f] < length_q[place_q[f]]));

    i_head :
    assert property (@(posedge clk) !rst_n || !listed_q[f] || position_q[f] != '0
        || head_q[place_q[f]] == frame_t'(f));

    i_ahead :
    assert property (@(posedge clk) !rst_n || !listed_q[f] || position_q[f] == '0
        || (listed_q[ahead_q[f]] && place_q[ahead_q[f]] == place_q[f]
            && position_q[ahead_q[f]] == position_q[f] - 1'b1
            && link_q[ahead_q[f]] == frame_t'(f)));

    i_behind :
    assert property (@(posedge clk) !rst_n || !listed_q[f]
        || position_q[f] + 1'b1 >= length_q[place_q[f]]
        || (listed_q[behind_q[f]] && place_q[behind_q[f]] == place_q[f]
            && position_q[behind_q[f]] == position_q[f] + 1'b1
            && ahead_q[behind_q[f]] == frame_t'(f) && link_q[f] == behind_q[f]));

    i_taken :
    assert property (@(posedge clk) !rst_n || !taken_q[f]
        || (listed_q[f] && position_q[f] == '0 && popping_q[place_q[f]]));

    i_taken_head :
    assert property (@(posedge clk) !rst_n || !listed_q[f] || position_q[f] != '0
        || taken_q[f] == popping_q[place_q[f]]);

  end
`endif

`endif

  // ==========================================================================
  // Reachability
  // ==========================================================================

  // The proof with the sweeper side reaches only its own points, and the
  // simulation all of them
`ifndef MERGE_PROOF_SWEEP
  // A frame joins an empty list while the entry's last tail is listed
  // behind another frame of another entry
  logic [ENTRIES-1:0] tail_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_written_q <= '0;
    end else if (append_now) begin
      tail_written_q[match_entry] <= 1'b1;
    end
  end

  c_stale_tail :
  cover property (@(posedge clk) rst_n && append_now && length_q[match_entry] == '0
      && tail_written_q[match_entry] && listed_q[tail_q[match_entry]]
      && place_q[tail_q[match_entry]] != match_entry
      && position_q[tail_q[match_entry]] + 1'b1 < length_q[place_q[tail_q[match_entry]]]);

  // The last entry passed over by the most pops the bound allows
  c_passed_over :
  cover property (@(posedge clk) rst_n && pop_ready[ENTRIES-1]
      && 32'(passed_q[ENTRIES-1]) == ENTRIES - 1);

  c_next_cycle_join :
  cover property (@(posedge clk) rst_n && alloc_last_q && match_valid && match_append
      && match_key == alloc_key_q);

  c_tracked_third :
  cover property (@(posedge clk) rst_n && pop_take && pop_handle == tracked
      && waiting_q[pop_entry] == count_t'(1) && found_total == count_t'(1));

  c_full_lists :
  cover property (@(posedge clk) rst_n && length_q[0] == count_t'(3) && length_q[1] == count_t'(2));

  c_acl_share :
  cover property (@(posedge clk) rst_n && pop_take && phase_q[pop_entry] == PHASE_ACL);

  c_release :
  cover property (@(posedge clk) rst_n && live[0] && $countones(live) == ENTRIES);

`endif

`ifdef VFW_SWEEP_CHECKS
  // Sweeper side: the longest lock wait, a lingering entry taken over, a
  // frame waiting on the sweeper's entry and read again at the release, an
  // attach order, and a key fetch beside a compare
  c_lock_waited :
  cover property (@(posedge clk) rst_n && lock_rsp_valid && 32'(lock_age_q) == LOCK_WAIT + 1);

  c_lock_take :
  cover property (@(posedge clk) rst_n && granted && live[lock_rsp_entry]);

  c_swept_join :
  cover property (@(posedge clk) rst_n && swept_valid_q && match_valid && match_append
      && match_entry == swept_entry_q);

  c_reread :
  cover property (@(posedge clk) rst_n && reread_valid);

  c_attach_order :
  cover property (@(posedge clk) rst_n && attach_taken && attach_valid_q);

  c_key_read :
  cover property (@(posedge clk) rst_n && key_read && m1_valid_q);
`endif

  // ==========================================================================
  // Concurrent forms for simulation
  // ==========================================================================

`ifndef FORMAL
  s_swept_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      granted |=> phase_q[swept_entry_q] == PHASE_SWEEP && key_q[swept_entry_q] == swept_key_q
      throughout (unlock_valid && unlock_ready) [-> 1])
  else $error("merge check: entry granted to the sweeper left it before the release");

  s_swept_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      swept_valid_q && match_valid && (match_alloc || match_check)
      |-> match_entry != swept_entry_q && !(match_alloc && match_key == swept_key_q))
  else $error("merge check: lookup took the sweeper's entry %0d or its key", swept_entry_q);

  s_attach_resident :
  assert property (@(posedge clk) disable iff (!rst_n)
      attached |-> phase_q[lock_rsp_entry] == PHASE_RESIDENT && key_q[lock_rsp_entry] == match_key)
  else $error("merge check: attach answer names entry %0d, not resident with the key",
              lock_rsp_entry);

  s_unlock_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      unlock_valid |-> phase_q[unlock_entry] == PHASE_SWEEP)
  else $error("merge check: release of entry %0d, which the sweeper does not hold", unlock_entry);

  s_attach_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      attached |=> (live[attach_entry_q] && key_q[attach_entry_q] == attach_key_q)
      throughout attach_taken [-> 1])
  else $error("merge check: attached entry %0d released before its order", attach_entry_q);

  s_lock_apart :
  assert property (@(posedge clk) disable iff (!rst_n) lock_fire |-> !req_valid ##1 !m1_valid_q)
  else $error("merge check: lock compared in the cycle of a lookup");

  s_lock_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid && !lock_hold_q |-> ##[1:LOCK_WAIT+1] lock_rsp_valid)
  else $error("merge check: lock not answered within %0d cycles", LOCK_WAIT + 1);

  s_key_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_read |=> !key_read_done || (key_read_data == key_read_key_q && live[key_read_entry_q]))
  else $error("merge check: key fetch of entry %0d returned another key", key_read_entry_q);

  s_key_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !key_shared(live, key_q))
  else $error("merge check: two live tracker entries hold one key");

  s_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid && match_alloc |-> !key_live(
      live, key_q, match_key
  ))
  else $error("merge check: entry allocated for a key that has one");

  s_join_own_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && (match_check || match_append)
      |-> live[match_entry] && key_q[match_entry] == match_key)
  else $error("merge check: frame joined entry %0d, which holds another key", match_entry);

  s_next_cycle_joins :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match_alloc ##1 match_valid && !match_fragment && !flushing
      && match_key == $past(
      match_key
  ) |-> (match_check || match_append) && match_entry == $past(
      match_entry
  ))
  else $error("merge check: frame behind the allocation of its key took no place in it");

  s_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> $onehot(
      {match_check, match_append, match_alloc, match_uncached, match_busy}
  ))
  else $error("merge check: lookup left the compare stages by no single way");

  s_tracked_joins :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match_append && match_handle == tracked
      |=> found_total == count_t'(1) && found[$past(
      match_entry
  )] == count_t'(1))
  else $error("merge check: joining frame %0d not found once in its list", tracked);

  s_tracked_once :
  assert property (@(posedge clk) disable iff (!rst_n) found_total == count_t'(tracked_listed))
  else $error("merge check: frame %0d found %0d times in the lists", tracked, found_total);

  s_tracked_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracked_listed |-> live[tracked_place] && tracked_position < waiting_q[tracked_place])
  else $error("merge check: frame %0d lost from its list", tracked);

  s_tracked_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_take && pop_handle == tracked
      |-> tracked_listed && !tracked_taken && pop_entry == tracked_place
      && tracked_position == '0)
  else $error("merge check: frame %0d handed out twice or out of merge order", tracked);

  s_tracked_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_pop && tracked_taken && cmd_entry == tracked_place
      |=> !tracked_listed && found_total == '0)
  else $error("merge check: frame %0d still listed after its pop", tracked);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_fair_sim
    s_pop_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_ready[e] && pop_take && pop_entry != entry_t'(e) |-> 32'(passed_q[e]) < ENTRIES - 1)
    else $error("merge check: entry %0d passed over by more than %0d pops", e, ENTRIES - 1);
  end

  s_head_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_take && tracked_listed && pop_entry == tracked_place && tracked_position == '0
      |-> pop_handle == tracked)
  else $error("merge check: head of list not handed out");

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_sim
    s_accounted :
    assert property (@(posedge clk) disable iff (!rst_n)
        live[e] |-> inflight_q[e] == held_q[e] + waiting_q[e])
    else $error("merge check: entry %0d frame count off", e);

    s_released_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        live[e] ##1 !live[e] |-> held_q[e] == '0 && length_q[e] == '0)
    else $error("merge check: entry %0d released with frames", e);
  end
`endif

`undef VFW_SWEEP_CHECKS

endmodule
