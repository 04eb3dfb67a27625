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
    localparam int unsigned BankAddrBits  = $clog2(Groups * Chunk),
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

  // Stage 1 holds the slice data, stage 2 the cluster products and row data,
  // stage 3 the chunk encodes and stage 4 the running first match.
  vfw_acl_token_t token_1_q;
  vfw_acl_token_t token_2_q;
  vfw_acl_token_t token_3_q;
  vfw_acl_token_t token_4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_1_q <= '0;
      token_2_q <= '0;
      token_3_q <= '0;
      token_4_q <= '0;
    end else begin
      token_1_q <= token;
      token_2_q <= token_1_q;
      token_3_q <= token_2_q;
      token_4_q <= token_3_q;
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
  // Final AND and chunk encode
  // ==========================================================================

  logic [AclGroupRules-1:0]                member_bits;
  logic [AclGroupRules-1:0]                match;
  logic [       Chunks-1:0]                chunk_any;
  logic [       Chunks-1:0][ChunkBits-1:0] chunk_index;
  logic [       Chunks-1:0]                chunk_any_q;
  logic [       Chunks-1:0][ChunkBits-1:0] chunk_index_q;

  assign member_bits = member_q[token_2_q.generation][token_2_q.group*AclGroupRules+:AclGroupRules];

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

  always_ff @(posedge clk) begin
    if (token_2_q.valid) begin
      chunk_any_q   <= chunk_any;
      chunk_index_q <= chunk_index;
    end
  end

  // ==========================================================================
  // First chunk, merge over groups
  // ==========================================================================

  logic                local_hit;
  logic [         7:0] local_index;
  logic                best_hit_q;
  logic [RuleBits-1:0] best_rule_q;

  always_comb begin
    local_hit   = |chunk_any_q;
    local_index = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (chunk_any_q[c]) begin
        local_index = {4'(c), chunk_index_q[c]};
      end
    end
  end

  logic took;
  logic took_q;

  assign took = token_3_q.valid && (token_3_q.group == '0 || !best_hit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_hit_q  <= 1'b0;
      best_rule_q <= '0;
      took_q      <= 1'b0;
    end else begin
      took_q <= took;
      if (took) begin
        best_hit_q  <= local_hit;
        best_rule_q <= {token_3_q.group, local_index};
      end
    end
  end

  // ==========================================================================
  // Action memory and response
  // ==========================================================================

  // The action memory is split by chunk. Every group reads the candidate of
  // each chunk while the first chunk is being chosen, so the action of the
  // last group is ready one cycle after its first match and the response
  // needs no read of its own.
  logic [      Chunks-1:0][ActionBits-1:0] bank_rdata;
  logic [  ActionBits-1:0]                 chosen;
  logic [  ActionBits-1:0]                 best_action_q;
  logic [  ActionBits-1:0]                 final_action;
  logic [BankAddrBits-1:0]                 write_addr;
  logic [   ChunkBits-1:0]                 write_bank;
  logic                                    finish;

  assign write_bank = action_slot[ChunkBits+ChunkBits-1:ChunkBits];
  assign write_addr = BankAddrBits'((32'(action_slot) >> (2 * ChunkBits)) * Chunk
                                  + 32'(action_slot[ChunkBits-1:0]));

  for (genvar c = 0; c < Chunks; c++) begin : g_action
    vfw_ram_1r1w #(
        .WIDTH(ActionBits),
        .DEPTH(Groups * Chunk)
    ) u_bank (
        .clk  (clk),
        .read (token_3_q.valid),
        .raddr(BankAddrBits'(32'(token_3_q.group) * Chunk + 32'(chunk_index_q[c]))),
        .rdata(bank_rdata[c]),
        .write(action_write && (write_bank == ChunkBits'(c))),
        .waddr(write_addr),
        .wdata({action, mirror})
    );
  end

  assign chosen = bank_rdata[best_rule_q[2*ChunkBits-1:ChunkBits]];

  always_ff @(posedge clk) begin
    if (token_4_q.valid && took_q) begin
      best_action_q <= chosen;
    end
  end

  assign finish       = token_4_q.valid && token_4_q.last;
  assign final_action = took_q ? chosen : best_action_q;

  // A miss reports rule 0 and a zero action, so no unwritten action entry
  // leaks out.
  always_comb begin
    rsp            = '0;
    rsp.hit        = best_hit_q;
    rsp.rule       = best_hit_q ? best_rule_q : '0;
    rsp.action     = best_hit_q ? vfw_action_e'(final_action[ActionBits-1:1]) : ACT_FORWARD;
    rsp.mirror     = best_hit_q && final_action[0];
    rsp.generation = token_4_q.generation;
    rsp.tag        = token_4_q.tag;
  end

  assign rsp_valid = finish;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_3_q.valid && token_3_q.group != '0 |-> token_4_q.valid
          && token_4_q.group == token_3_q.group - 1'b1);

  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      token.valid |-> 32'(token.group) < Groups && token.last == (32'(token.group) == Groups - 1));

  a_action_known_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid && rsp.hit |-> !$isunknown(rsp));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
