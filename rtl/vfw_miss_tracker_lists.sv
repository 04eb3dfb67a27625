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

  // Link behind the tail only while a frame stays listed
  logic link_behind;

  assign link_behind = waiting[join_entry] > count_t'(cmd_pop && cmd_entry == join_entry);

  // ==========================================================================
  // Updates
  // ==========================================================================

  // Next heads of the two lists that can pop in one cycle. Only these two
  // links are ever followed, so each is read once rather than per entry.
  handle_bits_t cmd_next_head;
  handle_bits_t reread_next_head;
  logic         cmd_next_upper;
  logic         cmd_next_generation;
  logic         reread_next_upper;
  logic         reread_next_generation;

  assign cmd_next_head          = link_q[head_q[cmd_entry]];
  assign reread_next_head       = link_q[head_q[reread_entry]];
  assign cmd_next_upper         = frame_upper_q[cmd_next_head];
  assign cmd_next_generation    = frame_generation_q[cmd_next_head];
  assign reread_next_upper      = frame_upper_q[reread_next_head];
  assign reread_next_generation = frame_generation_q[reread_next_head];

  // Data fields need no reset
  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic cmd_popped;
      logic popped;
      logic appended;
      cmd_popped = cmd_pop && cmd_entry == entry_t'(e);
      popped     = cmd_popped || (reread_pop && reread_entry == entry_t'(e));
      appended   = append_now && join_entry == entry_t'(e);

      // A pop that empties the list leaves the head to the next append
      if (popped) begin
        if (waiting[e] == count_t'(1)) begin
          head_q[e]            <= join_handle;
          head_upper_q[e]      <= join_upper;
          head_generation_q[e] <= join_generation;
        end else if (cmd_popped) begin
          head_q[e]            <= cmd_next_head;
          head_upper_q[e]      <= cmd_next_upper;
          head_generation_q[e] <= cmd_next_generation;
        end else begin
          head_q[e]            <= reread_next_head;
          head_upper_q[e]      <= reread_next_upper;
          head_generation_q[e] <= reread_next_generation;
        end
      end else if (appended && waiting[e] == '0) begin
        head_q[e]            <= join_handle;
        head_upper_q[e]      <= join_upper;
        head_generation_q[e] <= join_generation;
      end
      if (appended) begin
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

endmodule
