// ============================================================================
// vfw_sweeper_attach.sv : commit walk order applied to an entry's copy
// ============================================================================

module vfw_sweeper_attach
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
(
    input vfw_slot_t       slot,
    input vfw_attach_cmd_t attach,

    output logic      doom,
    output logic      write,
    output vfw_slot_t next
);

  // The order's entry was used to route it here
  logic unused_fields;

  assign unused_fields = ^{attach.entry};

  vfw_dir_decision_t lower;
  vfw_dir_decision_t upper;

  assign lower = vfw_dir_decision_t'(slot.lower_dir);
  assign upper = vfw_dir_decision_t'(slot.upper_dir);

  // A copy already of the new generation was opened or reopened by a lookup
  // of that generation, and takes no order. The walk may have read the table
  // before an older copy changed, so every other copy takes it.
  logic renewed;

  assign renewed = of_generation(slot, attach.generation);
  assign doom = slot.valid && !renewed && attach.doom;
  assign write = slot.valid && !renewed && !attach.doom;

  // The retire bits were judged on the rule the walk read. A copy whose rule
  // changed since then keeps its own rule.
  logic seen_rule;

  assign seen_rule = slot.rule_valid == attach.seen_rule_valid && slot.rule == attach.seen_rule;

  always_comb begin
    next            = slot;
    next.generation = attach.generation;

    // Revalidated decisions
    if (attach.decisions_valid) begin
      if (slot.decision_entry) begin
        next.lower_dir =
            vfw_dir_state_t'(revalidated_decision(lower, attach.decisions[0],
                                                  attach.decisions[0].valid, attach.generation));
        next.upper_dir =
            vfw_dir_state_t'(revalidated_decision(upper, attach.decisions[1],
                                                  attach.decisions[1].valid, attach.generation));
      end else begin
        next.rule_valid = attach.decisions[slot.orig_upper].rule_valid;
        next.rule       = attach.decisions[slot.orig_upper].rule;
        next.action     = attach.decisions[slot.orig_upper].action;
        next.mirror     = attach.decisions[slot.orig_upper].mirror;
      end

      // Retag, with rules that left the generation retired
    end else if (slot.decision_entry) begin
      next.lower_dir = vfw_dir_state_t'(retag_decision(lower, attach.generation, attach.retire[0]));
      next.upper_dir = vfw_dir_state_t'(retag_decision(upper, attach.generation, attach.retire[1]));
    end else if (attach.retire[0] && seen_rule) begin
      next.rule_valid = 1'b0;
      next.rule       = RetiredRule;
    end
  end

endmodule
