// ============================================================================
// vfw_policy_loader_regs.sv : loader register window and command checks
// ============================================================================

module vfw_policy_loader_regs
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    parameter  type         reg_req_t     = vfw_reg_req_t,
    parameter  type         reg_rsp_t     = vfw_reg_rsp_t,
    localparam int unsigned SlotCountBits = $clog2(CFG.rules) + 1,
    localparam int unsigned RowCountBits  = AclRowBits + 1
) (
    input logic clk,
    input logic rst_n,

    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    // Loader state
    input logic                                                  busy,
    input logic                                                  open,
    input logic                                                  fresh,
    input logic                                                  draining,
    input logic                                                  generation,
    input vfw_load_error_e                                       result,
    input logic            [             15:0]                   commits,
    input logic            [SlotCountBits-1:0]                   free_slots,
    input logic            [              1:0][RowCountBits-1:0] free_rows,
    input logic            [              1:0]                   slot_member,

    // Commands: one that runs, or the result of one that cannot
    output logic            start,
    output vfw_load_cmd_e   start_op,
    output logic            refused,
    output vfw_load_error_e refusal,

    // Staged rule
    output logic             [RuleBits-1:0]                 rule_slot,
    output vfw_action_e                                     rule_action,
    output logic                                            rule_mirror,
    output vfw_acl_ternary_t                                rule_value,
    output vfw_acl_ternary_t                                rule_mask,
    output logic             [         1:0][L4PortBits-1:0] rule_low,
    output logic             [         1:0][L4PortBits-1:0] rule_high
);

  // Bits of RULE_MISC that hold a field
  localparam logic [31:0] MiscBits = 32'h000F_FF0F;

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // ==========================================================================
  // Staging registers
  // ==========================================================================

  logic [    RuleBits-1:0]       rule_slot_q;
  logic [             2:0]       rule_action_q;
  logic [             3:0][31:0] src_q;
  logic [             3:0][31:0] src_mask_q;
  logic [             3:0][31:0] dst_q;
  logic [             3:0][31:0] dst_mask_q;
  logic [            31:0]       misc_q;
  logic [            31:0]       misc_mask_q;
  logic [             1:0][31:0] range_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic [AxilAddrBits-1:0]       offset;
  logic                          staging;
  logic                          mapped;
  logic [             1:0]       word;
  logic                          accept;
  logic                          write;

  assign offset = {reg_req.addr[AxilAddrBits-1:2], 2'b00};
  assign word = offset[3:2];
  assign staging = (offset >= RegRuleSlot) && (offset <= RegRuleDport);
  assign mapped  = staging || (offset == RegLoadCmd) || (offset == RegLoadStatus)
                 || (offset == RegLoadFree) || (offset == RegLoadRows);

  // No request is taken in reset or in the cycle it ends. A staging write
  // waits while a command runs, because the command reads the staged rule
  // until it ends.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign reg_ready = active_q && !(busy && reg_req.write && staging);
  assign accept = reg_valid && reg_ready;
  assign write = accept && reg_req.write;

  // ==========================================================================
  // Read data and answer
  // ==========================================================================

  logic [31:0] read_value;
  reg_rsp_t    rsp_next;
  logic [2:0]  action_word;

  // The reserved action code 3 keeps the action, as the control registers do
  assign action_word = 3'(merge(32'(rule_action_q), reg_req.data, reg_req.strb));

  always_comb begin
    read_value = '0;
    unique case (offset)
      RegLoadStatus: begin
        read_value[0]     = busy;
        read_value[1]     = open;
        read_value[2]     = open && fresh;
        read_value[3]     = draining;
        read_value[4]     = generation;
        read_value[11:8]  = result;
        read_value[31:16] = commits;
      end
      RegRuleSlot:     read_value = 32'(rule_slot_q);
      RegRuleAction:   read_value = 32'(rule_action_q);
      RegRuleMisc:     read_value = misc_q;
      RegRuleMiscMask: read_value = misc_mask_q;
      RegRuleSport:    read_value = range_q[0];
      RegRuleDport:    read_value = range_q[1];
      RegLoadFree:     read_value = 32'(free_slots);
      RegLoadRows:     read_value = (32'(free_rows[1]) << 16) | 32'(free_rows[0]);
      default: begin
        if (offset >= RegRuleSrcBase && offset < RegRuleSrcMask) begin
          read_value = src_q[word];
        end else if (offset >= RegRuleSrcMask && offset < RegRuleDstBase) begin
          read_value = src_mask_q[word];
        end else if (offset >= RegRuleDstBase && offset < RegRuleDstMask) begin
          read_value = dst_q[word];
        end else if (offset >= RegRuleDstMask && offset < RegRuleMisc) begin
          read_value = dst_mask_q[word];
        end
      end
    endcase
  end

  always_comb begin
    rsp_next       = '0;
    rsp_next.error = !mapped;
    if (!reg_req.write && mapped) begin
      rsp_next.data = read_value;
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_valid <= 1'b0;
      reg_rsp       <= '0;
      rule_slot_q   <= '0;
      rule_action_q <= '0;
      src_q         <= '0;
      src_mask_q    <= '0;
      dst_q         <= '0;
      dst_mask_q    <= '0;
      misc_q        <= '0;
      misc_mask_q   <= '0;
      range_q       <= '0;
    end else begin
      reg_rsp_valid <= accept;
      if (accept) begin
        reg_rsp <= rsp_next;
      end

      if (write && staging) begin
        unique case (offset)
          RegRuleSlot:
          rule_slot_q <= RuleBits'(merge(32'(rule_slot_q), reg_req.data, reg_req.strb));
          RegRuleAction: begin
            rule_action_q[2] <= action_word[2];
            if (action_word[1:0] != 2'd3) begin
              rule_action_q[1:0] <= action_word[1:0];
            end
          end
          RegRuleMisc: misc_q <= merge(misc_q, reg_req.data, reg_req.strb) & MiscBits;
          RegRuleMiscMask: misc_mask_q <= merge(misc_mask_q, reg_req.data, reg_req.strb) & MiscBits;
          RegRuleSport: range_q[0] <= merge(range_q[0], reg_req.data, reg_req.strb);
          RegRuleDport: range_q[1] <= merge(range_q[1], reg_req.data, reg_req.strb);
          default: begin
            if (offset >= RegRuleSrcBase && offset < RegRuleSrcMask) begin
              src_q[word] <= merge(src_q[word], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleSrcMask && offset < RegRuleDstBase) begin
              src_mask_q[word] <= merge(src_mask_q[word], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleDstBase && offset < RegRuleDstMask) begin
              dst_q[word] <= merge(dst_q[word], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleDstMask && offset < RegRuleMisc) begin
              dst_mask_q[word] <= merge(dst_mask_q[word], reg_req.data, reg_req.strb);
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Command checks
  // ==========================================================================

  // A command that cannot run only sets the result, in the order of the
  // result table: busy, draining, no build, then the rule's own checks.
  logic       command_write;
  logic       slot_in_range;
  logic [3:0] code;

  assign command_write = write && (offset == RegLoadCmd) && reg_req.strb[0];
  assign code          = reg_req.data[3:0];
  assign slot_in_range = 32'(rule_slot_q) < CFG.rules;

  always_comb begin
    refusal  = LOAD_OK;
    start_op = vfw_load_cmd_e'(code);
    if (busy) begin
      refusal = LOAD_ERR_BUSY;
    end else begin
      unique case (code)
        LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT: begin
          if (open) begin
            refusal = LOAD_ERR_BUSY;
          end else if (draining) begin
            refusal = LOAD_ERR_DRAINING;
          end
        end
        LOAD_ADD: begin
          if (!open) begin
            refusal = LOAD_ERR_NO_BUILD;
          end else if (!slot_in_range || (|slot_member)) begin
            refusal = LOAD_ERR_SLOT;
          end else if (rule_low[0] > rule_high[0] || rule_low[1] > rule_high[1]) begin
            refusal = LOAD_ERR_RANGE;
          end
        end
        LOAD_REMOVE: begin
          if (!open) begin
            refusal = LOAD_ERR_NO_BUILD;
          end else if (!slot_in_range || !slot_member[!generation]) begin
            refusal = LOAD_ERR_NOT_MEMBER;
          end
        end
        LOAD_COMMIT, LOAD_ABORT: begin
          if (!open) begin
            refusal = LOAD_ERR_NO_BUILD;
          end
        end
        default: refusal = LOAD_ERR_OP;
      endcase
    end
  end

  assign refused = command_write && (refusal != LOAD_OK);
  assign start = command_write && (refusal == LOAD_OK);

  // ==========================================================================
  // Staged rule
  // ==========================================================================

  assign rule_slot = rule_slot_q;
  assign rule_action = vfw_action_e'(rule_action_q[1:0]);
  assign rule_mirror = rule_action_q[2];

  always_comb begin
    rule_value.zone     = misc_q[3:0];
    rule_value.protocol = misc_q[15:8];
    rule_value.src_addr = src_q;
    rule_value.dst_addr = dst_q;
    rule_value.flags    = misc_q[19:16];
    rule_mask.zone      = misc_mask_q[3:0];
    rule_mask.protocol  = misc_mask_q[15:8];
    rule_mask.src_addr  = src_mask_q;
    rule_mask.dst_addr  = dst_mask_q;
    rule_mask.flags     = misc_mask_q[19:16];
    for (int f = 0; f < 2; f++) begin
      rule_low[f]  = range_q[f][15:0];
      rule_high[f] = range_q[f][31:16];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_valid && !reg_ready |=> reg_valid && $stable(
      reg_req
  ))
  else $error("register request dropped or changed before ready");

  a_answer_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> reg_rsp_valid)
  else $error("register request not answered in the next cycle");

  a_start_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && refused))
  else $error("command both started and refused");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
