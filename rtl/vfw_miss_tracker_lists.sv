// ============================================================================
// vfw_miss_tracker_lists.sv : waiting lists of the tracker entries
// ============================================================================

module vfw_miss_tracker_lists
  import vfw_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 64,
    parameter  int unsigned FRAME_BITS = 7,
    localparam int unsigned EntryBits  = TrackerBits,
    localparam int unsigned Frames     = 2 ** FRAME_BITS
) (
    input logic clk,
    input logic rst_n,

    // Frames waiting per entry, before this cycle's changes
    input logic [FRAME_BITS:0] waiting[ENTRIES],

    // Frame joining an entry, and whether it waits in the list
    input logic                  join_now,
    input logic                  append_now,
    input logic [ EntryBits-1:0] join_entry,
    input logic [FRAME_BITS-1:0] join_handle,
    input logic                  join_upper,
    input logic                  join_generation,

    // Heads taken by the state stage and by a sweeper release
    input logic                 cmd_pop,
    input logic [EntryBits-1:0] cmd_entry,
    input logic                 reread_pop,
    input logic [EntryBits-1:0] reread_entry,

    // List heads, and the head frame's direction and generation
    output logic [FRAME_BITS-1:0] head           [ENTRIES],
    output logic                  head_upper     [ENTRIES],
    output logic                  head_generation[ENTRIES]
);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [FRAME_BITS-1:0] handle_bits_t;
  typedef logic [FRAME_BITS:0] count_t;

  // ==========================================================================
  // State
  // ==========================================================================

  handle_bits_t              head_q             [ENTRIES];
  handle_bits_t              tail_q             [ENTRIES];

  // Direction and generation of each head frame, copied as the head moves
  // so that no entry selects them from the frame bits below
  logic                      head_upper_q       [ENTRIES];
  logic                      head_generation_q  [ENTRIES];

  // Second frame of each list with its bits, so that a pop moves it to the
  // head without following a link in the cycle of the pop
  handle_bits_t              second_q           [ENTRIES];
  logic                      second_upper_q     [ENTRIES];
  logic                      second_generation_q[ENTRIES];

  // Waiting-list links, one per frame handle
  handle_bits_t              link_q             [ Frames];

  // Direction and generation of every waiting frame
  logic         [Frames-1:0] frame_upper_q;
  logic         [Frames-1:0] frame_generation_q;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      head[e]            = head_q[e];
      head_upper[e]      = head_upper_q[e];
      head_generation[e] = head_generation_q[e];
    end
  end

  // ==========================================================================
  // Pops and appends of this cycle
  // ==========================================================================

  logic [ENTRIES-1:0] popped;
  logic [ENTRIES-1:0] appended;
  logic [ENTRIES-1:0] tail_listed;
  logic               link_behind;

  // The tail stays listed unless this cycle's pop takes the last frame, so
  // each entry works this out before the joining entry is known
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      popped[e] = (cmd_pop && cmd_entry == entry_t'(e))
          || (reread_pop && reread_entry == entry_t'(e));
      appended[e] = append_now && join_entry == entry_t'(e);
      tail_listed[e] = waiting[e] > count_t'(cmd_pop && cmd_entry == entry_t'(e));
    end
  end

  assign link_behind = tail_listed[join_entry];

  // ==========================================================================
  // Second frames after a pop
  // ==========================================================================

  // A pop moves the second frame to the head at once, and the new second
  // frame is read through the head's link in the next cycle, when any link
  // written by an append of the pop cycle has landed. The next pop of the
  // same entry comes several cycles later, after a new offer.
  logic   cmd_advance_q;
  entry_t cmd_advance_entry_q;
  logic   reread_advance_q;
  entry_t reread_advance_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_advance_q    <= 1'b0;
      reread_advance_q <= 1'b0;
    end else begin
      cmd_advance_q    <= cmd_pop;
      reread_advance_q <= reread_pop;
    end
  end

  always_ff @(posedge clk) begin
    cmd_advance_entry_q    <= cmd_entry;
    reread_advance_entry_q <= reread_entry;
  end

  handle_bits_t cmd_next_second;
  handle_bits_t reread_next_second;

  assign cmd_next_second    = link_q[head_q[cmd_advance_entry_q]];
  assign reread_next_second = link_q[head_q[reread_advance_entry_q]];

  // ==========================================================================
  // Updates
  // ==========================================================================

  // Data fields need no reset
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      // A pop that empties the list leaves the head to the next append
      if (popped[e]) begin
        if (waiting[e] == count_t'(1)) begin
          head_q[e]            <= join_handle;
          head_upper_q[e]      <= join_upper;
          head_generation_q[e] <= join_generation;
        end else begin
          head_q[e]            <= second_q[e];
          head_upper_q[e]      <= second_upper_q[e];
          head_generation_q[e] <= second_generation_q[e];
        end
      end else if (appended[e] && waiting[e] == '0) begin
        head_q[e]            <= join_handle;
        head_upper_q[e]      <= join_upper;
        head_generation_q[e] <= join_generation;
      end

      // An append to a list of one frame names the second frame itself,
      // ahead of a second frame read for an earlier pop, which then only
      // found the link of a list with one frame
      if (appended[e] && !popped[e] && waiting[e] == count_t'(1)) begin
        second_q[e]            <= join_handle;
        second_upper_q[e]      <= join_upper;
        second_generation_q[e] <= join_generation;
      end else if (cmd_advance_q && cmd_advance_entry_q == entry_t'(e)) begin
        second_q[e]            <= cmd_next_second;
        second_upper_q[e]      <= frame_upper_q[cmd_next_second];
        second_generation_q[e] <= frame_generation_q[cmd_next_second];
      end else if (reread_advance_q && reread_advance_entry_q == entry_t'(e)) begin
        second_q[e]            <= reread_next_second;
        second_upper_q[e]      <= frame_upper_q[reread_next_second];
        second_generation_q[e] <= frame_generation_q[reread_next_second];
      end

      if (appended[e]) begin
        tail_q[e] <= join_handle;
      end
    end

    // The tail of an empty list is stale and may name a frame that now waits
    // in another list, so an append links only behind a frame still listed.
    if (append_now && link_behind) begin
      link_q[tail_q[join_entry]] <= join_handle;
    end
    if (join_now) begin
      frame_upper_q[join_handle]      <= join_upper;
      frame_generation_q[join_handle] <= join_generation;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The second frame is read a cycle after the pop, so the same list must
  // not pop again in that cycle
  a_pop_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_advance_q && popped[cmd_advance_entry_q])
      && !(reread_advance_q && popped[reread_advance_entry_q]))
  else $error("tracker lists: pop of a list in the cycle after its last pop");

  a_second_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pop && waiting[cmd_entry] > count_t'(1) |-> second_q[cmd_entry] == link_q[head_q[cmd_entry]])
  else $error("tracker lists: second frame of entry %0d is not the head's link", cmd_entry);
`endif

endmodule
