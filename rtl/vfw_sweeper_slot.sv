// ============================================================================
// vfw_sweeper_slot.sv : sweeper decisions on one connection slot
// ============================================================================

module vfw_sweeper_slot
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgDefault
) (
    // The slot as first read, and as read again under the lock
    input vfw_slot_t      first,
    input vfw_slot_high_t first_high,
    input vfw_slot_t      again,
    input vfw_slot_high_t again_high,

    input logic [TimestampBits-1:0]                    now,
    input logic [ TimeoutCount-1:0][TimestampBits-1:0] timeouts,
    input logic [TimestampBits-1:0]                    evict_idle,
    input logic                                        walk,
    input logic                                        evict,
    input logic                                        generation,
    input logic [    CFG.rules-1:0]                    members,

    // Revalidated decisions of the directions looked up
    input vfw_dir_decision_t [1:0] verdicts,
    input logic              [1:0] acl_need,

    output logic            confirmed,
    output vfw_slot_t       retagged,
    output logic      [1:0] first_retire,
    output logic      [1:0] acl_dirs,
    output logic            denied,
    output vfw_slot_t       revalidated
);

  localparam int unsigned RuleIndexBits = $clog2(CFG.rules);

  // Membership of a rule slot in the generation in force
  function automatic logic member(input logic [RuleBits-1:0] rule);
    return (32'(rule) < CFG.rules) && members[rule[RuleIndexBits-1:0]];
  endfunction

  // ==========================================================================
  // Confirmation under the lock
  // ==========================================================================

  // Decisions of the re-read
  vfw_dir_decision_t lower_decision;
  vfw_dir_decision_t upper_decision;

  assign lower_decision = vfw_dir_decision_t'(again.lower_dir);
  assign upper_decision = vfw_dir_decision_t'(again.upper_dir);

  // A re-read already of the new generation needs nothing from the walk
  logic renewed;

  assign renewed = of_generation(again, generation);

  // The walk judges the connection as the lock finds it, whatever
  // generation its first read showed. Aging and eviction also need the same
  // generation and state, and the slot still idle.
  logic same;
  logic idle_for_evict;
  logic idle_for_age;

  assign same = same_connection(first, first_high, again, again_high);
  assign idle_for_evict = TimestampBits'(now - again.last_seen) >= evict_idle;
  assign idle_for_age = idle_past(again, now, timeouts[timeout_index(again)]);

  always_comb begin
    if (walk) begin
      confirmed = same && !renewed;
    end else begin
      confirmed = same && again.generation == first.generation && again.state == first.state
          && (evict ? idle_for_evict : idle_for_age);
    end
  end

  // ==========================================================================
  // Keep mode
  // ==========================================================================

  // New generation, and a rule that left it points at the retired counter.
  // Decision entries do the same per direction.
  logic [1:0] retire;

  always_comb begin
    retire[0] = lower_decision.valid && lower_decision.rule_valid && !member(lower_decision.rule);
    retire[1] = upper_decision.valid && upper_decision.rule_valid && !member(upper_decision.rule);
    retagged = again;
    retagged.generation = generation;
    if (again.decision_entry) begin
      retagged.lower_dir = vfw_dir_state_t'(retag_decision(lower_decision, generation, retire[0]));
      retagged.upper_dir = vfw_dir_state_t'(retag_decision(upper_decision, generation, retire[1]));
    end else if (again.rule_valid && !member(again.rule)) begin
      retagged.rule_valid = 1'b0;
      retagged.rule       = RetiredRule;
    end
  end

  // The same judgement on the first read, for an attached entry
  vfw_dir_decision_t first_lower;
  vfw_dir_decision_t first_upper;

  assign first_lower = vfw_dir_decision_t'(first.lower_dir);
  assign first_upper = vfw_dir_decision_t'(first.upper_dir);

  always_comb begin
    if (first.decision_entry) begin
      first_retire[0] = first_lower.valid && first_lower.rule_valid && !member(first_lower.rule);
      first_retire[1] = first_upper.valid && first_upper.rule_valid && !member(first_upper.rule);
    end else begin
      first_retire[0] = first.rule_valid && !member(first.rule);
      first_retire[1] = 1'b0;
    end
  end

  // ==========================================================================
  // Revalidate mode
  // ==========================================================================

  // Both directions of a decision entry that hold a decision, and the
  // originator's in any case
  always_comb begin
    if (first.decision_entry) begin
      acl_dirs = {first_upper.valid, first_lower.valid};
      acl_dirs[first.orig_upper] = 1'b1;
    end else begin
      acl_dirs = first.orig_upper ? 2'b10 : 2'b01;
    end
  end

  // Denied when the originator's new action drops
  vfw_dir_decision_t origin_verdict;

  assign origin_verdict = verdicts[first.orig_upper];
  assign denied         = origin_verdict.action == ACT_DROP;

  // Revalidated from the re-read
  vfw_dir_decision_t lower_revalidated;
  vfw_dir_decision_t upper_revalidated;

  assign lower_revalidated = revalidated_decision(
      lower_decision, verdicts[0], acl_need[0], generation
  );
  assign upper_revalidated = revalidated_decision(
      upper_decision, verdicts[1], acl_need[1], generation
  );

  always_comb begin
    revalidated = again;
    revalidated.generation = generation;
    if (again.decision_entry) begin
      revalidated.lower_dir = vfw_dir_state_t'(lower_revalidated);
      revalidated.upper_dir = vfw_dir_state_t'(upper_revalidated);
    end else begin
      revalidated.rule_valid = origin_verdict.rule_valid;
      revalidated.rule       = origin_verdict.rule;
      revalidated.action     = origin_verdict.action;
      revalidated.mirror     = origin_verdict.mirror;
    end
  end

  // Decision fields that the slot's judgements do not read
  logic unused_fields;

  assign unused_fields = ^{first_lower, first_upper, origin_verdict};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  always_comb begin
    a_confirmed_valid :
    assert (!confirmed || $isunknown(again) || again.valid)
    else $error("empty way confirmed");
    a_originator_looked_up :
    assert ($isunknown(first) || acl_dirs[first.orig_upper])
    else $error("originator direction not revalidated");
  end

`endif

endmodule
