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

  // A copy whose rule changed since the walk read it was opened again in the
  // new generation, so the order no longer applies to it
  logic same_rule;

  assign same_rule = slot.valid && slot.rule_valid == attach.seen_rule_valid
      && slot.rule == attach.seen_rule;
  assign doom = same_rule && attach.doom;
  assign write = same_rule && !attach.doom;

  always_comb begin
    vfw_dir_decision_t lower;
    vfw_dir_decision_t upper;
    lower           = vfw_dir_decision_t'(slot.lower_dir);
    upper           = vfw_dir_decision_t'(slot.upper_dir);
    next            = slot;
    next.generation = attach.generation;

    // Revalidated decisions
    if (attach.decisions_valid) begin
      if (slot.decision_entry) begin
        if (attach.decisions[0].valid)
          next.lower_dir = vfw_dir_state_t'(stored_decision(attach.decisions[0]));
        if (attach.decisions[1].valid)
          next.upper_dir = vfw_dir_state_t'(stored_decision(attach.decisions[1]));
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
    end else if (attach.retire[0]) begin
      next.rule_valid = 1'b0;
      next.rule       = RetiredRule;
    end
  end

endmodule
