// ============================================================================
// vfw_miss_tracker_offer.sv : round-robin offer of waiting-frame pops
// ============================================================================

module vfw_miss_tracker_offer
  import vfw_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 64,
    parameter  int unsigned FRAME_BITS = 7,
    localparam int unsigned EntryBits  = TrackerBits
) (
    input logic clk,
    input logic rst_n,

    input logic [   ENTRIES-1:0] ready,
    input logic [FRAME_BITS-1:0] head [ENTRIES],

    output logic                  offer_valid,
    output logic [ EntryBits-1:0] offer_entry,
    output logic [FRAME_BITS-1:0] offer_handle,
    input  logic                  take
);

  typedef logic [EntryBits-1:0] entry_t;

  // Pops are offered round robin from the entry after the last one taken.
  // While an entry stays ready, at most ENTRIES - 1 pops of other entries are
  // taken ahead of its own, because each of them moves the pointer closer.
  // The offer is chosen a cycle ahead, to keep the list heads off the state
  // stage's RAM addresses. Both choices, with and without a take of the
  // current offer, are made from flops, and the take only selects one.
  // The head frame of each choice is selected with it and registered, so
  // that the handle leaves from a flop. The head of a ready entry stays put
  // until its pop is taken, because only that pop moves it.

  // Lowest set bit by a tree of pairs, so the depth grows with the log of
  // the entry count
  localparam int unsigned TreeSize = 2 ** $clog2(ENTRIES);

  function automatic logic [EntryBits:0] first_set(input logic [ENTRIES-1:0] bits);
    logic   [TreeSize-1:0] found;
    entry_t                index [TreeSize];
    found = TreeSize'(bits);
    for (int e = 0; e < TreeSize; e++) begin
      index[e] = entry_t'(e);
    end
    for (int span = 1; span < TreeSize; span = span * 2) begin
      for (int e = 0; e < TreeSize; e += 2 * span) begin
        if (!found[e]) index[e] = index[e+span];
        found[e] = found[e] || found[e+span];
      end
    end
    return {found[0], index[0]};
  endfunction

  // First ready entry at or after the pointer, else the first ready one
  function automatic logic [EntryBits:0] choose(input logic [ENTRIES-1:0] bits,
                                                input entry_t pointer);
    logic [ENTRIES-1:0] after;
    logic [EntryBits:0] wrapped;
    logic [EntryBits:0] ahead;
    for (int e = 0; e < ENTRIES; e++) begin
      after[e] = bits[e] && entry_t'(e) >= pointer;
    end
    ahead   = first_set(after);
    wrapped = first_set(bits);
    return ahead[EntryBits] ? ahead : wrapped;
  endfunction

  typedef logic [FRAME_BITS-1:0] handle_bits_t;

  entry_t               pop_next_q;
  entry_t               pop_entry_q;
  logic                 pop_valid_q;
  handle_bits_t         pop_handle_q;
  entry_t               pop_after_take;
  logic   [ENTRIES-1:0] ready_rest;
  logic   [EntryBits:0] pop_hold;
  logic   [EntryBits:0] pop_moved;

  always_comb begin
    pop_after_take          = (32'(pop_entry_q) == ENTRIES - 1) ? '0 : pop_entry_q + 1'b1;
    ready_rest              = ready;
    ready_rest[pop_entry_q] = 1'b0;
    pop_hold                = choose(ready, pop_next_q);
    pop_moved               = choose(ready_rest, pop_after_take);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_next_q  <= '0;
      pop_valid_q <= 1'b0;
      pop_entry_q <= '0;
    end else if (take) begin
      pop_next_q                 <= pop_after_take;
      {pop_valid_q, pop_entry_q} <= pop_moved;
    end else begin
      {pop_valid_q, pop_entry_q} <= pop_hold;
    end
  end

  // Data field, which needs no reset
  always_ff @(posedge clk) begin
    pop_handle_q <= take ? head[entry_t'(pop_moved)] : head[entry_t'(pop_hold)];
  end

  assign offer_valid  = pop_valid_q;
  assign offer_entry  = pop_entry_q;
  assign offer_handle = pop_handle_q;

endmodule
