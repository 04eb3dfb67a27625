// ============================================================================
// vfw_policy_loader_book.sv : loader membership and interval row use
// ============================================================================

module vfw_policy_loader_book
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    localparam int unsigned Groups        = CFG.rules / AclGroupRules,
    localparam int unsigned SlotIndexBits = $clog2(CFG.rules),
    localparam int unsigned SlotCountBits = SlotIndexBits + 1,
    localparam int unsigned RowCountBits  = AclRowBits + 1
) (
    input logic clk,
    input logic rst_n,

    input logic generation,
    input logic flip,
    input logic fresh,
    input logic fresh_open,

    // Changes, all to the shadow generation
    input logic                       init,
    input logic                       member_set,
    input logic                       member_clear,
    input logic [  SlotIndexBits-1:0] slot,
    input logic                       shadow_clear,
    input logic                       shadow_copy_members,
    input logic                       shadow_copy_rows,
    input logic                       shadow_fresh,
    input logic                       field,
    input logic                       row_take,
    input logic                       row_drop,
    input logic [     AclRowBits-1:0] row,
    input logic                       last_write,
    input logic [AclIntervalBits-1:0] last_value,

    // Views
    output logic [              1:0]                                        slot_member,
    input  logic [ AclGroupBits-1:0]                                        group,
    output logic [AclGroupRules-1:0]                                        live_group,
    output logic [              1:0][             1:0][AclIntervalBits-1:0] last,
    output logic [SlotCountBits-1:0]                                        free_slots,
    output logic [              1:0][RowCountBits-1:0]                      free_rows,
    output logic [   AclRowBits-1:0]                                        first_free,
    output logic [    CFG.rules-1:0]                                        live_members
);

  localparam int unsigned Rows = AclPortRows;

  logic                                                             shadow;
  logic                                                             live;

  logic [    CFG.rules-1:0]                                        live_member_q;
  logic [    CFG.rules-1:0]                                        shadow_member_q;
  logic [              1:0][              1:0][           Rows-1:0] used_q;
  logic [              1:0][              1:0][AclIntervalBits-1:0] last_q;
  logic [              1:0][SlotCountBits-1:0]                      member_count_q;
  logic [SlotCountBits-1:0]                                         both_members_q;
  logic [              1:0][              1:0][   RowCountBits-1:0] used_count_q;
  logic [              1:0][ RowCountBits-1:0]                      both_rows_q;

  assign shadow = !generation;
  assign live = generation;

  // Membership is held as live and shadow rather than by generation, and the
  // two trade places at the flip, so that the live vector leaves flip-flops
  // without a generation select over every rule
  assign live_members = live_member_q;

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_member_q   <= '0;
      shadow_member_q <= '0;
      used_q         <= '0;
      last_q         <= '0;
      member_count_q <= '0;
      both_members_q <= '0;
      used_count_q   <= '0;
      both_rows_q    <= '0;
    end else begin
      // Every table starts as one interval on row 0
      if (init) begin
        used_q       <= {4{Rows'(1)}};
        used_count_q <= {4{RowCountBits'(1)}};
        both_rows_q  <= {2{RowCountBits'(1)}};
      end

      if (flip) begin
        live_member_q   <= shadow_member_q;
        shadow_member_q <= live_member_q;
      end

      if (member_set) begin
        shadow_member_q[slot] <= 1'b1;
        member_count_q[shadow] <= member_count_q[shadow] + 1'b1;
      end
      if (member_clear) begin
        shadow_member_q[slot] <= 1'b0;
        member_count_q[shadow] <= member_count_q[shadow] - 1'b1;
        if (live_member_q[slot]) begin
          both_members_q <= both_members_q - 1'b1;
        end
      end

      if (shadow_clear) begin
        shadow_member_q        <= '0;
        member_count_q[shadow] <= '0;
        both_members_q         <= '0;
        used_q[shadow]         <= '0;
        used_count_q[shadow]   <= '0;
        both_rows_q            <= '0;
        last_q[shadow]         <= '0;
      end
      if (shadow_copy_members) begin
        shadow_member_q        <= live_member_q;
        member_count_q[shadow] <= member_count_q[live];
        both_members_q         <= member_count_q[live];
      end
      if (shadow_copy_rows) begin
        used_q[shadow]       <= used_q[live];
        used_count_q[shadow] <= used_count_q[live];
        both_rows_q          <= used_count_q[live];
        last_q[shadow]       <= last_q[live];
      end
      if (shadow_fresh) begin
        for (int f = 0; f < 2; f++) begin
          used_q[shadow][f]       <= Rows'(1);
          used_count_q[shadow][f] <= RowCountBits'(1);
          both_rows_q[f]          <= RowCountBits'(used_q[live][f][0]);
          last_q[shadow][f]       <= '0;
        end
      end

      if (row_take) begin
        used_q[shadow][field][row]  <= 1'b1;
        used_count_q[shadow][field] <= used_count_q[shadow][field] + 1'b1;
        if (used_q[live][field][row]) begin
          both_rows_q[field] <= both_rows_q[field] + 1'b1;
        end
      end
      if (row_drop) begin
        used_q[shadow][field][row]  <= 1'b0;
        used_count_q[shadow][field] <= used_count_q[shadow][field] - 1'b1;
        if (used_q[live][field][row]) begin
          both_rows_q[field] <= both_rows_q[field] - 1'b1;
        end
      end
      if (last_write) begin
        last_q[shadow][field] <= last_value;
      end
    end
  end

  // ==========================================================================
  // Views
  // ==========================================================================

  assign slot_member = generation ? {live_member_q[slot], shadow_member_q[slot]}
                                  : {shadow_member_q[slot], live_member_q[slot]};
  assign last        = last_q;

  always_comb begin
    live_group = '0;
    for (int g = 0; g < Groups; g++) begin
      if (32'(group) == g) begin
        live_group = live_member_q[g*AclGroupRules+:AclGroupRules];
      end
    end
  end

  assign free_slots = SlotCountBits'(CFG.rules) - member_count_q[0] - member_count_q[1]
                    + both_members_q;

  // A fresh build may take any row its own intervals leave, an edit build
  // only the rows that neither generation uses.
  for (genvar f = 0; f < 2; f++) begin : g_free_rows
    assign free_rows[f] = fresh_open
        ? RowCountBits'(Rows) - used_count_q[shadow][f]
        : RowCountBits'(Rows) - used_count_q[0][f] - used_count_q[1][f] + both_rows_q[f];
  end

  // Lowest row the current field may take. The search is split over two
  // registers to meet the clock, so first_free follows a change of field or
  // of row use two cycles later, and the sequencer waits for it.
  localparam int unsigned SearchGroups = 8;
  localparam int unsigned GroupRows = Rows / SearchGroups;
  localparam int unsigned GroupRowBits = $clog2(GroupRows);
  localparam int unsigned SearchGroupBits = $clog2(SearchGroups);

  logic [        Rows-1:0]                   row_free;
  logic [SearchGroups-1:0]                   group_free;
  logic [SearchGroups-1:0][GroupRowBits-1:0] group_lowest;
  logic [SearchGroups-1:0]                   group_free_q;
  logic [SearchGroups-1:0][GroupRowBits-1:0] group_lowest_q;
  logic [  AclRowBits-1:0]                   lowest;

  assign row_free = ~used_q[shadow][field] & (fresh ? '1 : ~used_q[live][field]);

  // Lowest free row of each group
  always_comb begin
    for (int g = 0; g < SearchGroups; g++) begin
      group_free[g]   = |row_free[g*GroupRows+:GroupRows];
      group_lowest[g] = '0;
      for (int r = GroupRows - 1; r >= 0; r--) begin
        if (row_free[g*GroupRows+r]) begin
          group_lowest[g] = GroupRowBits'(r);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    group_free_q   <= group_free;
    group_lowest_q <= group_lowest;
  end

  // Lowest group with a free row
  always_comb begin
    lowest = '0;
    for (int g = SearchGroups - 1; g >= 0; g--) begin
      if (group_free_q[g]) begin
        lowest = {SearchGroupBits'(g), group_lowest_q[g]};
      end
    end
  end

  always_ff @(posedge clk) begin
    first_free <= lowest;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_set_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_set |-> !live_member_q[slot] && !shadow_member_q[slot])
  else $error("slot made a member while it belongs to a generation");

  a_clear_member :
  assert property (@(posedge clk) disable iff (!rst_n) member_clear |-> shadow_member_q[slot])
  else $error("slot taken out of the shadow generation it is not in");

  a_flip_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip |-> !member_set && !member_clear && !shadow_clear && !shadow_copy_members)
  else $error("membership changed in the cycle of a flip");

  a_flip_generation :
  assert property (@(posedge clk) disable iff (!rst_n) flip |=> generation != $past(generation))
  else $error("membership traded without a change of generation");

  a_take_free_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> row_free[row])
  else $error("interval row taken while in use");

  a_drop_used_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_drop |-> used_q[shadow][field][row])
  else $error("interval row dropped while not in use");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
