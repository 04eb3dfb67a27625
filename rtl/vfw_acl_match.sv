// ============================================================================
// vfw_acl_match.sv : final AND, first match, action memory
// ============================================================================

module vfw_acl_match
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    parameter  type         rsp_t         = vfw_acl_rsp_t,
    localparam int unsigned Groups        = CFG.rules / AclGroupRules,
    localparam int unsigned Chunk         = 16,
    localparam int unsigned Chunks        = AclGroupRules / Chunk,
    localparam int unsigned ChunkBits     = $clog2(Chunk),
    localparam int unsigned ActionBits    = $bits(vfw_action_e) + 1,
    localparam int unsigned WordActions   = 8,
    localparam int unsigned EntryBits     = $clog2(WordActions),
    localparam int unsigned ActionWords   = CFG.rules / WordActions,
    localparam int unsigned WordAddrBits  = $clog2(ActionWords),
    localparam int unsigned RuleIndexBits = $clog2(CFG.rules)
) (
    input logic clk,
    input logic rst_n,

    input vfw_acl_token_t                                      token,
    input logic           [AclClusters-1:0][AclGroupRules-1:0] cluster_q,
    input logic           [            1:0][AclGroupRules-1:0] row_word,

    input logic                     member_write,
    input logic                     member_generation,
    input logic [RuleIndexBits-1:0] member_slot,
    input logic                     member_value,
    input logic                     member_whole,
    input logic [AclGroupRules-1:0] member_word,

    input  logic                     group_generation,
    // One group at the layout size leaves the select unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ AclGroupBits-1:0] group_select,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [AclGroupRules-1:0] group_member,

    input logic                            action_write,
    input logic        [RuleIndexBits-1:0] action_slot,
    input vfw_action_e                     action,
    input logic                            mirror,

    output logic rsp_valid,
    output rsp_t rsp
);

  // ==========================================================================
  // Token pipeline
  // ==========================================================================

  // Stage 1 holds the slice data, stage 2 the cluster products and row data
  // and stage 3 the action word of the running first match.
  vfw_acl_token_t token_1_q;
  vfw_acl_token_t token_2_q;
  vfw_acl_token_t token_3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_1_q <= '0;
      token_2_q <= '0;
      token_3_q <= '0;
    end else begin
      token_1_q <= token;
      token_2_q <= token_1_q;
      token_3_q <= token_2_q;
    end
  end

  // ==========================================================================
  // Membership
  // ==========================================================================

  logic [1:0][CFG.rules-1:0] member_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else if (member_write && member_whole) begin
      member_q[member_generation][(32'(member_slot)/AclGroupRules)*AclGroupRules+:AclGroupRules]
          <= member_word;
    end else if (member_write) begin
      member_q[member_generation][member_slot] <= member_value;
    end
  end

  assign group_member =
      member_q[group_generation][32'(group_select)%Groups*AclGroupRules+:AclGroupRules];

  // ==========================================================================
  // Final AND and first match
  // ==========================================================================

  logic [AclGroupRules-1:0]                member_bits;
  logic [AclGroupRules-1:0]                match;
  logic [       Chunks-1:0]                chunk_any;
  logic [       Chunks-1:0][ChunkBits-1:0] chunk_index;

  assign member_bits =
      member_q[token_2_q.generation][32'(token_2_q.group)%Groups*AclGroupRules+:AclGroupRules];

  always_comb begin
    match = member_bits & row_word[0] & row_word[1];
    for (int c = 0; c < AclClusters; c++) begin
      match &= cluster_q[c];
    end
  end

  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    logic [Chunk-1:0] bits;

    assign bits         = match[c*Chunk+:Chunk];
    assign chunk_any[c] = |bits;

    always_comb begin
      chunk_index[c] = '0;
      for (int i = Chunk - 1; i >= 0; i--) begin
        if (bits[i]) begin
          chunk_index[c] = ChunkBits'(i);
        end
      end
    end
  end

  logic                local_hit;
  logic [         7:0] local_index;
  logic                best_hit_q;
  logic [RuleBits-1:0] best_rule_q;

  always_comb begin
    local_hit   = |chunk_any;
    local_index = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (chunk_any[c]) begin
        local_index = {4'(c), chunk_index[c]};
      end
    end
  end

  // Merge over groups
  logic took;
  logic took_q;

  assign took = token_2_q.valid && (token_2_q.group == '0 || !best_hit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_hit_q  <= 1'b0;
      best_rule_q <= '0;
      took_q      <= 1'b0;
    end else begin
      took_q <= took;
      if (took) begin
        best_hit_q  <= local_hit;
        best_rule_q <= {token_2_q.group, local_index};
      end
    end
  end

  // ==========================================================================
  // Action memory and response
  // ==========================================================================

  // Each group reads the word of its own first match in the cycle that
  // finds it, so the action of the last group is ready one cycle later and
  // the response needs no read of its own. Eight
  // actions share a word, and the macros have no write mask, so an action
  // write reads its word from a second copy that lookups never read and
  // writes both copies one cycle later. A lookup that reads the word in
  // that cycle takes the new word from the write path.
  logic [WordAddrBits-1:0]                 lookup_addr;
  logic [WordAddrBits-1:0]                 write_addr_q;
  logic [ WordActions-1:0][ActionBits-1:0] lookup_word;
  logic [ WordActions-1:0][ActionBits-1:0] ram_word;
  logic [ WordActions-1:0][ActionBits-1:0] old_word;
  logic [ WordActions-1:0][ActionBits-1:0] new_word;
  logic [ WordActions-1:0][ActionBits-1:0] forward_word_q;
  logic                                    forward_q;
  logic                                    pending_q;
  logic [   EntryBits-1:0]                 entry_q;
  logic [  ActionBits-1:0]                 value_q;
  logic [  ActionBits-1:0]                 chosen;
  logic [  ActionBits-1:0]                 best_action_q;
  logic [  ActionBits-1:0]                 final_action;
  logic                                    finish;

  assign lookup_addr = WordAddrBits'({token_2_q.group, local_index} >> EntryBits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      forward_q <= 1'b0;
    end else begin
      pending_q <= action_write;
      forward_q <= pending_q && token_2_q.valid && (lookup_addr == write_addr_q);
    end
  end

  always_ff @(posedge clk) begin
    if (action_write) begin
      write_addr_q <= WordAddrBits'(action_slot >> EntryBits);
      entry_q      <= action_slot[EntryBits-1:0];
      value_q      <= {action, mirror};
    end
    forward_word_q <= new_word;
  end

  always_comb begin
    new_word          = old_word;
    new_word[entry_q] = value_q;
  end

  vfw_ram_1r1w #(
      .WIDTH      (WordActions * ActionBits),
      .DEPTH      (ActionWords),
      .FORCE_MACRO(1'b1)
  ) u_action (
      .clk  (clk),
      .read (token_2_q.valid),
      .raddr(lookup_addr),
      .rdata(ram_word),
      .write(pending_q),
      .waddr(write_addr_q),
      .wdata(new_word)
  );

  vfw_ram_1r1w #(
      .WIDTH      (WordActions * ActionBits),
      .DEPTH      (ActionWords),
      .FORCE_MACRO(1'b1)
  ) u_action_copy (
      .clk  (clk),
      .read (action_write),
      .raddr(WordAddrBits'(action_slot >> EntryBits)),
      .rdata(old_word),
      .write(pending_q),
      .waddr(write_addr_q),
      .wdata(new_word)
  );

  assign lookup_word = forward_q ? forward_word_q : ram_word;
  assign chosen      = lookup_word[best_rule_q[EntryBits-1:0]];

  always_ff @(posedge clk) begin
    if (token_3_q.valid && took_q) begin
      best_action_q <= chosen;
    end
  end

  assign finish       = token_3_q.valid && token_3_q.last;
  assign final_action = took_q ? chosen : best_action_q;

  // The response leaves from its own register. A miss reports rule 0 and a
  // zero action, so no unwritten action entry leaks out.
  logic rsp_valid_q;
  rsp_t rsp_next;
  rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= finish;
    end
  end

  always_comb begin
    rsp_next            = '0;
    rsp_next.hit        = best_hit_q;
    rsp_next.rule       = best_hit_q ? best_rule_q : '0;
    rsp_next.action     = best_hit_q ? vfw_action_e'(final_action[ActionBits-1:1]) : ACT_FORWARD;
    rsp_next.mirror     = best_hit_q && final_action[0];
    rsp_next.generation = token_3_q.generation;
    rsp_next.tag        = token_3_q.tag;
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      rsp_q <= rsp_next;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp       = rsp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_2_q.valid && token_2_q.group != '0 |-> token_3_q.valid
          && token_3_q.group == token_2_q.group - 1'b1);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      token.valid |-> 32'(token.group) < Groups && token.last == (32'(token.group) == Groups - 1));

  // The late write reads its registers, so no action write may follow
  // another in the next cycle.
  a_action_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) action_write |=> !action_write);

  a_action_known_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.hit |-> !$isunknown(rsp));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
