// ============================================================================
// vfw_miss_tracker_match.sv : tracker key tags, key store and confirm
// ============================================================================

module vfw_miss_tracker_match
  import vfw_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 64,
    parameter  int unsigned TAG_BITS  = 32,
    parameter  int unsigned SPILLS    = 2,
    parameter  type         key_t     = vfw_key_t,
    localparam int unsigned EntryBits = TrackerBits,
    localparam int unsigned KeyBits   = $bits(key_t)
) (
    input logic clk,
    input logic rst_n,

    // Stage 1: key and tag of a lookup or lock request
    input logic                compare,
    input logic                cacheable,
    input key_t                compare_key,
    input logic [TAG_BITS-1:0] compare_tag,
    input logic [ ENTRIES-1:0] live,

    // Stage 2: the compared key and the entry allocated for it
    input  key_t                 stage_key,
    output logic                 hit,
    output logic [EntryBits-1:0] hit_entry,
    output logic                 collide,
    output logic                 spill_room,
    output logic [  ENTRIES-1:0] spilled,
    input  logic                 alloc,
    input  logic [EntryBits-1:0] alloc_entry,

    // Key reads of the bucket read stage, answered in cycles whose compare
    // reads no candidate
    input  logic                 key_read,
    input  logic [EntryBits-1:0] key_read_entry,
    output logic                 key_read_done,
    output key_t                 key_read_data
);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // ==========================================================================
  // Entry tags and spill slots
  // ==========================================================================

  // An entry whose tag was free when it was allocated keeps the tag, so live
  // tagged entries never share one. An entry allocated while another live
  // entry held its tag keeps its whole key in a spill slot instead, and is
  // found by a full compare there.
  tag_t                tag_q         [ENTRIES];
  logic                tagged_q      [ENTRIES];

  logic   [SPILLS-1:0] spill_valid_q;
  entry_t              spill_entry_q [ SPILLS];
  key_t                spill_key_q   [ SPILLS];
  logic   [SPILLS-1:0] spill_used;
  logic   [SPILLS-1:0] spill_free;
  logic   [SPILLS-1:0] spill_pick;

  always_comb begin
    for (int s = 0; s < SPILLS; s++) begin
      spill_used[s] = spill_valid_q[s] && live[spill_entry_q[s]];
    end
    spill_free = ~spill_used;
    spill_pick = spill_free & (~spill_free + 1'b1);
  end

  assign spill_room = |spill_free;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      spilled[e] = !tagged_q[e];
    end
  end

  // ==========================================================================
  // Stage 1: tag compare
  // ==========================================================================

  logic   [ENTRIES-1:0] tag_hits;
  logic                 candidate_found;
  entry_t               candidate;

  // Live tagged entries hold distinct tags, so at most one bit is set and
  // the index is an OR of the set bits
  always_comb begin
    candidate = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      tag_hits[e] = cacheable && live[e] && tagged_q[e] && tag_q[e] == compare_tag;
      if (tag_hits[e]) candidate |= entry_t'(e);
    end
    candidate_found = |tag_hits;
  end

  logic                cand_valid_q;
  entry_t              cand_q;
  tag_t                stage_tag_q;
  logic                forward_q;
  logic                forward_tag_q;
  entry_t              forward_entry_q;
  logic   [SPILLS-1:0] spill_match_q;
  logic                alloc_tagged;

  // The entry allocated in this cycle is not in the tags or slots yet, so
  // the compare also looks at the key being allocated
  always_ff @(posedge clk) begin
    if (compare) begin
      cand_valid_q    <= candidate_found;
      cand_q          <= candidate;
      stage_tag_q     <= compare_tag;
      forward_q       <= cacheable && alloc && stage_key == compare_key;
      forward_tag_q   <= cacheable && alloc_tagged && stage_tag_q == compare_tag;
      forward_entry_q <= alloc_entry;
      for (int s = 0; s < SPILLS; s++) begin
        spill_match_q[s] <= cacheable && spill_used[s] && spill_key_q[s] == compare_key;
      end
    end
  end

  // ==========================================================================
  // Key store
  // ==========================================================================

  // Every entry's key is written at its allocation. A compare reads its
  // candidate in the same cycle, and the bucket read stage gets the port in
  // every cycle without a candidate, so that a flood of new keys leaves it
  // free. A key read may be asked in any cycle and is told with the data
  // whether it was answered, because the tag compare that decides it is too
  // late for a handshake across the bucket read stage.
  logic   candidate_read;
  logic   key_ram_read;
  entry_t key_ram_raddr;
  key_t   stored_key;
  logic   key_read_done_q;

  assign candidate_read = compare && candidate_found;
  assign key_ram_read   = candidate_read || key_read;
  assign key_ram_raddr  = candidate_read ? candidate : key_read_entry;
  assign key_read_data  = stored_key;
  assign key_read_done  = key_read_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_read_done_q <= 1'b0;
    end else begin
      key_read_done_q <= key_read && !candidate_read;
    end
  end

  vfw_ram_1r1w #(
      .WIDTH(KeyBits),
      .DEPTH(ENTRIES)
  ) u_keys (
      .clk  (clk),
      .read (key_ram_read),
      .raddr(key_ram_raddr[$clog2(ENTRIES)-1:0]),
      .rdata(stored_key),
      .write(alloc),
      .waddr(alloc_entry[$clog2(ENTRIES)-1:0]),
      .wdata(stage_key)
  );

  // ==========================================================================
  // Stage 2: confirm
  // ==========================================================================

  logic                candidate_live;
  logic                confirmed;
  logic   [SPILLS-1:0] spill_hits;
  entry_t              spill_match_entry;

  assign candidate_live = cand_valid_q && live[cand_q];
  assign confirmed      = candidate_live && stored_key == stage_key;

  always_comb begin
    spill_match_entry = '0;
    for (int s = 0; s < SPILLS; s++) begin
      spill_hits[s] = spill_match_q[s] && live[spill_entry_q[s]];
      if (spill_match_q[s]) spill_match_entry |= spill_entry_q[s];
    end
  end

  // The entry is chosen from flops alone, and only the hit waits for the
  // key read and the entries' state. A spill slot that matched in stage 1
  // selects its entry even if that entry has gone since. It then gives no
  // hit, and no other entry can hit, because the key was that entry's alone.
  assign hit = forward_q || confirmed || (|spill_hits);
  assign hit_entry = forward_q ? forward_entry_q : ((|spill_match_q) ? spill_match_entry : cand_q);

  // A miss whose tag is held by a live entry of another key
  assign collide = (candidate_live && !confirmed) || forward_tag_q;

  assign alloc_tagged = alloc && !collide;

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_valid_q <= '0;
    end else if (alloc) begin
      for (int s = 0; s < SPILLS; s++) begin
        if (collide && spill_pick[s]) begin
          spill_valid_q[s] <= 1'b1;
        end else if (spill_entry_q[s] == alloc_entry) begin
          spill_valid_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_q[alloc_entry]    <= stage_tag_q;
      tagged_q[alloc_entry] <= !collide;
      for (int s = 0; s < SPILLS; s++) begin
        if (collide && spill_pick[s]) begin
          spill_entry_q[s] <= alloc_entry;
          spill_key_q[s]   <= stage_key;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Keys of the entries as allocated, for the checks
  key_t key_q[ENTRIES];

  always_ff @(posedge clk) begin
    if (alloc) begin
      key_q[alloc_entry] <= stage_key;
    end
  end

  logic alloc_key_taken;

  always_comb begin
    alloc_key_taken = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      alloc_key_taken |= live[e] && key_q[e] == stage_key;
    end
  end

  // A live tagged entry's key must come with the entry's tag, since the tag
  // is a function of the key while any entry is live
  logic tag_agrees;

  always_comb begin
    tag_agrees = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (live[e] && tagged_q[e] && key_q[e] == compare_key && tag_q[e] != compare_tag) begin
        tag_agrees = 1'b0;
      end
    end
  end

  a_key_tag :
  assert property (@(posedge clk) disable iff (!rst_n) compare && cacheable |-> tag_agrees)
  else $error("tracker: key compared with a tag other than its entry's");

  a_one_entry_per_key :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !alloc_key_taken)
  else $error("tracker: second entry allocated for one key");

  entry_t spill_hit_entry;

  always_comb begin
    spill_hit_entry = '0;
    for (int s = 0; s < SPILLS; s++) begin
      if (spill_hits[s]) spill_hit_entry |= spill_entry_q[s];
    end
  end

  a_hit_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      hit |-> hit_entry == (forward_q ? forward_entry_q : ((|spill_hits) ? spill_hit_entry : cand_q)))
  else $error("tracker: hit entry chosen from a spill slot whose entry has gone");

  a_one_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) compare |-> $onehot0(tag_hits))
  else $error("tracker: two live tagged entries share a tag");

  a_spill_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc && collide |-> spill_room)
  else $error("tracker: entry with a shared tag allocated and no spill slot free");

  a_key_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      key_read |-> live[key_read_entry] && !(alloc && alloc_entry == key_read_entry))
  else $error("tracker: key read of an entry that is free or being allocated");

  // The key store must return the key written at the allocation
  logic   confirm_check_q;
  entry_t confirm_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      confirm_check_q <= 1'b0;
    end else begin
      confirm_check_q <= candidate_read;
    end
  end

  always_ff @(posedge clk) begin
    confirm_entry_q <= candidate;
  end

  a_key_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      confirm_check_q && live[confirm_entry_q] |-> stored_key == key_q[confirm_entry_q])
  else $error("tracker: key store read back another key for entry %0d", confirm_entry_q);
`endif

endmodule
