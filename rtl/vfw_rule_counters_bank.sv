// ============================================================================
// vfw_rule_counters_bank.sv : one bank of rule counters with combining
// ============================================================================

module vfw_rule_counters_bank #(
    parameter  int unsigned ENTRIES          = 128,
    parameter  int unsigned ARRIVALS         = 2,
    parameter  int unsigned ARRIVAL_PKT_BITS = 2,
    parameter  int unsigned ARRIVAL_LEN_BITS = 15,
    localparam int unsigned IndexBits        = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // Updates for this bank, distinct indices. An update that finds no slot
    // is refused and offered again by its port's queue.
    input  logic [ARRIVALS-1:0]                       arrival_valid,
    input  logic [ARRIVALS-1:0][       IndexBits-1:0] arrival_index,
    input  logic [ARRIVALS-1:0][ARRIVAL_PKT_BITS-1:0] arrival_packets,
    input  logic [ARRIVALS-1:0][ARRIVAL_LEN_BITS-1:0] arrival_bytes,
    input  logic                                      arrival_swap,
    output logic [ARRIVALS-1:0]                       arrival_refused,

    // Zeroing of one word, issued in the cycle it is presented
    input logic                 clear_valid,
    input logic [IndexBits-1:0] clear_index,

    // Counter read, held until read_issue
    input  logic                 read_valid,
    input  logic [IndexBits-1:0] read_index,
    output logic                 read_issue,

    output logic        done_valid,
    output logic [63:0] done_packets,
    output logic [63:0] done_bytes,

    // Bit 62 of a counter set by this write-back
    output logic half,

    // Room for every arrival of a cycle, from the slots alone
    output logic roomy,

    output logic ready
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned Slots           = 8;
  localparam int unsigned SlotBits        = $clog2(Slots);
  localparam int unsigned PacketDeltaBits = 8;
  localparam int unsigned ByteDeltaBits   = 22;
  localparam int unsigned CountBits       = 64;
  localparam int unsigned HalfBits        = 32;
  localparam int unsigned HalfFlagBit     = 62;
  localparam int unsigned WordBits        = 2 * CountBits;
  // verilog_format: on

  // ==========================================================================
  // Clearing pass after reset
  // ==========================================================================

  // The pass writes zeros over the RAM, one word per cycle. Updates that
  // arrive meanwhile wait in the slots. In the engine none arrive, because
  // the connection table's own walk after reset is at least as long.

  logic                 walking_q;
  logic [IndexBits-1:0] walk_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q    <= 1'b1;
      walk_index_q <= '0;
    end else if (walking_q) begin
      walk_index_q <= walk_index_q + IndexBits'(1);
      if (walk_index_q == IndexBits'(ENTRIES - 1)) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign ready = !walking_q;

  // ==========================================================================
  // Pending slots
  // ==========================================================================

  logic [    Slots-1:0]                      slot_valid_q;
  logic [    Slots-1:0][      IndexBits-1:0] slot_index_q;
  logic [    Slots-1:0][PacketDeltaBits-1:0] slot_packets_q;
  logic [    Slots-1:0][  ByteDeltaBits-1:0] slot_bytes_q;
  logic [ SlotBits-1:0]                      rotate_q;

  // ==========================================================================
  // Words in the read-modify-write pipeline
  // ==========================================================================

  logic                                      p1_valid_q;
  logic [IndexBits-1:0]                      p1_index_q;
  logic                                      p2_valid_q;
  logic [IndexBits-1:0]                      p2_index_q;

  // A word issued in the last two cycles has not been written back yet
  function automatic logic in_flight(logic [IndexBits-1:0] index, logic valid_1,
                                     logic [IndexBits-1:0] index_1, logic valid_2,
                                     logic [IndexBits-1:0] index_2);
    return (valid_1 && (index_1 == index)) || (valid_2 && (index_2 == index));
  endfunction

  // ==========================================================================
  // Issue choice
  // ==========================================================================

  // Priority: clearing pass, loader clear, read, then the slots in turn.
  // While a read waits for its word to leave the pipeline, that word's slot
  // is held back and the other slots go on issuing.
  logic [    Slots-1:0] slot_eligible;
  logic                 slot_any;
  logic [ SlotBits-1:0] slot_pick;
  logic                 read_ok;

  logic                 op_valid;
  logic                 op_walk;
  logic                 op_clear;
  logic                 op_read;
  logic                 op_slot;
  logic [IndexBits-1:0] op_index;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_eligible[s] = slot_valid_q[s] &&
          !in_flight(slot_index_q[s], p1_valid_q, p1_index_q, p2_valid_q, p2_index_q) &&
          !(read_valid && (slot_index_q[s] == read_index));
    end
  end

  // Round robin: the first eligible slot at or after rotate_q, else the
  // first eligible slot
  logic [IndexBits-1:0] slot_pick_index;

  always_comb begin
    slot_any  = 1'b0;
    slot_pick = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_eligible[s]) begin
        slot_any  = 1'b1;
        slot_pick = SlotBits'(s);
      end
    end
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_eligible[s] && (SlotBits'(s) >= rotate_q)) begin
        slot_pick = SlotBits'(s);
      end
    end
  end

  always_comb begin
    slot_pick_index = '0;
    for (int s = 0; s < Slots; s++) begin
      if (SlotBits'(s) == slot_pick) begin
        slot_pick_index = slot_index_q[s];
      end
    end
  end

  assign read_ok = read_valid && !in_flight(
      read_index, p1_valid_q, p1_index_q, p2_valid_q, p2_index_q
  );

  always_comb begin
    op_walk  = 1'b0;
    op_clear = 1'b0;
    op_read  = 1'b0;
    op_slot  = 1'b0;
    op_index = '0;
    if (walking_q) begin
      op_walk  = 1'b1;
      op_index = walk_index_q;
    end else if (clear_valid) begin
      op_clear = 1'b1;
      op_index = clear_index;
    end else if (read_ok) begin
      op_read  = 1'b1;
      op_index = read_index;
    end else if (slot_any) begin
      op_slot  = 1'b1;
      op_index = slot_pick_index;
    end
  end

  assign op_valid   = op_walk || op_clear || op_read || op_slot;
  assign read_issue = op_read;

  // ==========================================================================
  // Slot update
  // ==========================================================================

  // The issued word takes its slot's pending count, and a clear drops it
  // along with this cycle's update of the same word.
  logic [          Slots-1:0]                    slot_hit;
  logic [PacketDeltaBits-1:0]                    op_packets;
  logic [  ByteDeltaBits-1:0]                    op_bytes;
  logic [       ARRIVALS-1:0]                    arrival_live;
  logic [       ARRIVALS-1:0][        Slots-1:0] arrival_match;
  logic [       ARRIVALS-1:0][        Slots-1:0] arrival_alloc;
  logic [       ARRIVALS-1:0]                    arrival_lost;
  logic [       ARRIVALS-1:0]                    arrival_new;
  logic [       ARRIVALS-1:0]                    turn_new;
  logic [       ARRIVALS-1:0][        Slots-1:0] turn_alloc;
  logic [       ARRIVALS-1:0]                    turn_lost;
  logic [          Slots-1:0]                    slot_keep;
  logic [          Slots-1:0]                    slot_next_valid;
  logic [          Slots-1:0][PacketDeltaBits:0] slot_next_packets;
  logic [          Slots-1:0][  ByteDeltaBits:0] slot_next_bytes;

  always_comb begin
    op_packets = '0;
    op_bytes   = '0;
    for (int s = 0; s < Slots; s++) begin
      slot_hit[s] = op_valid && !op_walk && slot_valid_q[s] && (slot_index_q[s] == op_index);
      if (slot_hit[s] && !op_clear) begin
        op_packets = slot_packets_q[s];
        op_bytes   = slot_bytes_q[s];
      end
      slot_keep[s] = slot_valid_q[s] && !slot_hit[s];
    end
  end

  always_comb begin
    for (int a = 0; a < ARRIVALS; a++) begin
      arrival_live[a] = arrival_valid[a] && !(op_clear && (arrival_index[a] == op_index));
      for (int s = 0; s < Slots; s++) begin
        arrival_match[a][s] = arrival_live[a] && slot_valid_q[s] &&
            (slot_index_q[s] == arrival_index[a]);
      end
      arrival_new[a] = arrival_live[a] && (arrival_match[a] == '0);
    end
  end

  // Free slots go to the new words in turn, the first turn alternating
  // between the arrivals so that neither port's queue waits behind the other
  always_comb begin
    logic [Slots-1:0] taken;
    taken = slot_valid_q;
    for (int turn = 0; turn < ARRIVALS; turn++) begin
      turn_new[turn]   = arrival_swap ? arrival_new[ARRIVALS-1-turn] : arrival_new[turn];
      turn_alloc[turn] = '0;
      turn_lost[turn]  = turn_new[turn];
      if (turn_new[turn]) begin
        for (int s = Slots - 1; s >= 0; s--) begin
          if (!taken[s]) begin
            turn_alloc[turn]    = '0;
            turn_alloc[turn][s] = 1'b1;
            turn_lost[turn]     = 1'b0;
          end
        end
      end
      taken = taken | turn_alloc[turn];
    end
    for (int a = 0; a < ARRIVALS; a++) begin
      arrival_alloc[a] = arrival_swap ? turn_alloc[ARRIVALS-1-a] : turn_alloc[a];
      arrival_lost[a]  = arrival_swap ? turn_lost[ARRIVALS-1-a] : turn_lost[a];
    end
  end

  // Arrivals have distinct indices, so at most one of them lands in a slot
  // and each slot needs a single adder
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [PacketDeltaBits:0] add_packets;
      logic [  ByteDeltaBits:0] add_bytes;
      slot_next_valid[s] = slot_keep[s];
      add_packets        = '0;
      add_bytes          = '0;
      for (int a = 0; a < ARRIVALS; a++) begin
        if (arrival_match[a][s] || arrival_alloc[a][s]) begin
          slot_next_valid[s] = 1'b1;
          add_packets        = (PacketDeltaBits + 1)'(arrival_packets[a]);
          add_bytes          = (ByteDeltaBits + 1)'(arrival_bytes[a]);
        end
      end
      slot_next_packets[s] = (slot_keep[s] ? {1'b0, slot_packets_q[s]} : '0) + add_packets;
      slot_next_bytes[s]   = (slot_keep[s] ? {1'b0, slot_bytes_q[s]} : '0) + add_bytes;
    end
  end

  assign arrival_refused = arrival_lost;

  always_comb begin
    int unsigned free;
    free = 0;
    for (int s = 0; s < Slots; s++) begin
      free += 32'(!slot_valid_q[s]);
    end
    roomy = free >= ARRIVALS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q   <= '0;
      slot_index_q   <= '0;
      slot_packets_q <= '0;
      slot_bytes_q   <= '0;
      rotate_q       <= '0;
    end else begin
      slot_valid_q <= slot_next_valid;
      for (int s = 0; s < Slots; s++) begin
        slot_packets_q[s] <= slot_next_packets[s][PacketDeltaBits-1:0];
        slot_bytes_q[s]   <= slot_next_bytes[s][ByteDeltaBits-1:0];
        for (int a = 0; a < ARRIVALS; a++) begin
          if (arrival_alloc[a][s]) begin
            slot_index_q[s] <= arrival_index[a];
          end
        end
      end
      if (op_slot) begin
        rotate_q <= (32'(slot_pick) == Slots - 1) ? '0 : slot_pick + SlotBits'(1);
      end
    end
  end

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================

  logic                       p1_clear_q;
  logic                       p1_read_q;
  logic [PacketDeltaBits-1:0] p1_packets_q;
  logic [  ByteDeltaBits-1:0] p1_bytes_q;

  logic                       p2_read_q;
  logic [       HalfBits-1:0] p2_packets_low_q;
  logic                       p2_packets_carry_q;
  logic [       HalfBits-1:0] p2_packets_high_q;
  logic [       HalfBits-1:0] p2_bytes_low_q;
  logic                       p2_bytes_carry_q;
  logic [       HalfBits-1:0] p2_bytes_high_q;

  logic [       WordBits-1:0] ram_rdata;
  logic [       WordBits-1:0] old_word;
  logic [         HalfBits:0] packets_low_sum;
  logic [         HalfBits:0] bytes_low_sum;
  logic [      CountBits-1:0] new_packets;
  logic [      CountBits-1:0] new_bytes;

  // Word layout: packets in 63:0, bytes in 127:64
  vfw_ram_1r1w #(
      .WIDTH      (WordBits),
      .DEPTH      (ENTRIES),
      .FORCE_MACRO(1'b1)
  ) u_ram (
      .clk  (clk),
      .read (op_valid && !op_walk && !op_clear),
      .raddr(op_index),
      .rdata(ram_rdata),
      .write(p2_valid_q),
      .waddr(p2_index_q),
      .wdata({new_bytes, new_packets})
  );

  // Low halves in the first stage, carries into the high halves in the second
  assign old_word        = p1_clear_q ? '0 : ram_rdata;
  assign packets_low_sum = {1'b0, old_word[HalfBits-1:0]} + (HalfBits + 1)'(p1_packets_q);
  assign bytes_low_sum   = {1'b0, old_word[CountBits+:HalfBits]} + (HalfBits + 1)'(p1_bytes_q);
  assign new_packets     = {p2_packets_high_q + HalfBits'(p2_packets_carry_q), p2_packets_low_q};
  assign new_bytes       = {p2_bytes_high_q + HalfBits'(p2_bytes_carry_q), p2_bytes_low_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p1_index_q <= '0;
      p1_clear_q <= 1'b0;
      p1_read_q  <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_index_q <= '0;
      p2_read_q  <= 1'b0;
    end else begin
      p1_valid_q <= op_valid;
      p1_index_q <= op_index;
      p1_clear_q <= op_walk || op_clear;
      p1_read_q  <= op_read;
      p2_valid_q <= p1_valid_q;
      p2_index_q <= p1_index_q;
      p2_read_q  <= p1_valid_q && p1_read_q;
    end
  end

  // Data stages
  always_ff @(posedge clk) begin
    p1_packets_q       <= op_packets;
    p1_bytes_q         <= op_bytes;
    p2_packets_low_q   <= packets_low_sum[HalfBits-1:0];
    p2_packets_carry_q <= packets_low_sum[HalfBits];
    p2_packets_high_q  <= old_word[HalfBits+:HalfBits];
    p2_bytes_low_q     <= bytes_low_sum[HalfBits-1:0];
    p2_bytes_carry_q   <= bytes_low_sum[HalfBits];
    p2_bytes_high_q    <= old_word[CountBits+HalfBits+:HalfBits];
  end

  assign done_valid   = p2_valid_q && p2_read_q;
  assign done_packets = new_packets;
  assign done_bytes   = new_bytes;

  // Bit 62 is bit 30 of the high half
  logic packets_half;
  logic bytes_half;

  assign packets_half = new_packets[HalfFlagBit] && !p2_packets_high_q[HalfFlagBit-HalfBits];
  assign bytes_half   = new_bytes[HalfFlagBit] && !p2_bytes_high_q[HalfFlagBit-HalfBits];
  assign half         = p2_valid_q && (packets_half || bytes_half);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  logic delta_overflow;
  logic slots_unique;

  always_comb begin
    delta_overflow = 1'b0;
    slots_unique   = $onehot0(slot_hit);
    for (int s = 0; s < Slots; s++) begin
      delta_overflow |= slot_next_packets[s][PacketDeltaBits] || slot_next_bytes[s][ByteDeltaBits];
    end
    for (int a = 0; a < ARRIVALS; a++) begin
      slots_unique &= $onehot0(arrival_match[a]);
    end
  end

  a_no_delta_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !delta_overflow)
  else $error("rule counter pending count overflow");

  // The wrapper does not forward, so a word is never read while written
  a_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_valid && !op_walk && !op_clear && p2_valid_q) |-> (op_index != p2_index_q))
  else $error("rule counter word read during its write-back");

  a_issue_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (op_read || op_slot) |-> !in_flight(
      op_index, p1_valid_q, p1_index_q, p2_valid_q, p2_index_q
  ))
  else $error("rule counter word issued while in the pipeline");

  a_one_arrival_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !(|((arrival_match[0] | arrival_alloc[0]) &
      (arrival_match[1] | arrival_alloc[1]))))
  else $error("two rule counter arrivals in one slot");

  a_one_slot_per_word :
  assert property (@(posedge clk) disable iff (!rst_n) slots_unique)
  else $error("rule counter word held in two slots");

  a_clear_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> !walking_q)
  else $error("rule counter clear during the clearing pass");

  a_read_waits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_valid && !walking_q) |-> ##[0:4] (read_issue || !read_valid))
  else $error("rule counter read not issued within 4 cycles");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arrival_valid, clear_valid, read_valid}
  ))
  else $error("rule counter bank strobe unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
