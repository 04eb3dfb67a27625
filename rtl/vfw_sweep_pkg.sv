// ============================================================================
// vfw_sweep_pkg.sv : sweeper and admission types
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
package vfw_sweep_pkg;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned TimeoutCount = 8;
  localparam int unsigned TokenBits    = 16;
  localparam int unsigned LfsrBits     = 16;
  // verilog_format: on

  // Random refusal draw, x^16 + x^14 + x^13 + x^11 + 1 in Fibonacci form
  localparam logic [LfsrBits-1:0] LfsrSeed = 16'hACE1;

  // ==========================================================================
  // Idle timeouts
  // ==========================================================================

  // verilog_format: off
  typedef enum logic [2:0] {
    TIMEOUT_SYN       = 3'd0,
    TIMEOUT_EST       = 3'd1,
    TIMEOUT_FIN       = 3'd2,
    TIMEOUT_CLOSE     = 3'd3,
    TIMEOUT_UDP_NEW   = 3'd4,
    TIMEOUT_UDP_EST   = 3'd5,
    TIMEOUT_ICMP      = 3'd6,
    TIMEOUT_STATELESS = 3'd7
  } vfw_timeout_e;
  // verilog_format: on

  // ==========================================================================
  // Admission
  // ==========================================================================

  typedef enum logic [1:0] {
    ADMIT_OK     = 2'd0,
    ADMIT_TOKEN  = 2'd1,  // zone bucket empty or rate zero
    ADMIT_RANDOM = 2'd2   // random refusal above the threshold
  } vfw_admit_e;

  typedef struct packed {
    logic [ZoneBits-1:0] zone;
    logic [7:0]          tag;
  } vfw_admit_req_t;

  typedef struct packed {
    vfw_admit_e result;
    logic [7:0] tag;
  } vfw_admit_rsp_t;

  // ==========================================================================
  // Sweeper lock requests to the tracker
  // ==========================================================================

  // Answer of the tracker to a lock request. Attach is given only to the
  // commit walk, and only for an entry that holds the connection.
  typedef enum logic [1:0] {
    LOCK_GRANTED = 2'd0,  // new entry for the sweeper
    LOCK_HELD    = 2'd1,  // key already has an entry, still reading
    LOCK_ATTACH  = 2'd2,  // key has an entry that holds the connection
    LOCK_FULL    = 2'd3   // no free entry
  } vfw_lock_result_e;

  typedef struct packed {
    vfw_key_t                 key;
    logic                     walk;  // commit walk, may attach
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
  } vfw_lock_req_t;

  typedef struct packed {
    vfw_lock_result_e       result;
    logic [TrackerBits-1:0] entry;
  } vfw_lock_rsp_t;

  // Tag bits of the sweeper's table operations
  // verilog_format: off
  localparam int unsigned SweepTagAction = 0;  // read, write or delete under a lock
  localparam int unsigned SweepTagWalk   = 1;  // scan read of the walk cursor
  localparam int unsigned SweepTagEpoch  = 2;  // scan epoch of its cursor
  // verilog_format: on

  // Eviction of an insert's candidate: the ways to free, as the insert read
  // its bucket
  typedef struct packed {
    logic [BankBits-1:0]           bank;
    logic [BucketRowBits-1:0]      row;
    logic [WayBits-1:0]            way;
    logic                          pair;
    logic [Ways-1:0][SlotBits-1:0] ways;
    logic [TrackerBits-1:0]        tag;
  } vfw_evict_req_t;

  typedef struct packed {
    logic                   evicted;  // every occupant deleted
    logic [TrackerBits-1:0] tag;
  } vfw_evict_rsp_t;

  // Order to an attached entry, built from the slot as the walk read it. A
  // copy already of the new generation takes no order, and the retire bits
  // apply only while the copy holds the rule the walk read.
  typedef struct packed {
    logic [TrackerBits-1:0]  entry;
    logic                    doom;
    logic                    generation;
    logic                    seen_rule_valid;
    logic [RuleBits-1:0]     seen_rule;
    logic                    decisions_valid;  // revalidated decisions below
    vfw_dir_decision_t [1:0] decisions;        // upper in 1, lower in 0
    logic [1:0]              retire;           // rule no longer a member
  } vfw_attach_cmd_t;

  // Answer to an order, given in the cycle the entry takes it, with the rule
  // and generation of the copy that the order found
  typedef struct packed {
    logic                doomed;
    logic [RuleBits-1:0] rule;
    logic                generation;
  } vfw_attach_rsp_t;

  // A connection whose rule left the generation keeps its decision and
  // carries this rule with rule_valid clear, which counts its frames against
  // the retired-rule counter. A no-match decision carries rule 0.
  localparam logic [RuleBits-1:0] RetiredRule = '1;

  // A direction's decision under a new generation, with its rule retired
  // when it left that generation
  function automatic vfw_dir_decision_t retag_decision(input vfw_dir_decision_t decision,
                                                       input logic generation, input logic retired);
    vfw_dir_decision_t result;
    result = decision;
    if (decision.valid) begin
      result.generation = generation;
      if (retired) begin
        result.rule_valid = 1'b0;
        result.rule       = RetiredRule;
      end
    end
    return result;
  endfunction

  // A revalidated direction's new decision, stored only when it allows, so
  // that a denied direction is looked up again at its next frame
  function automatic vfw_dir_decision_t stored_decision(input vfw_dir_decision_t decision);
    vfw_dir_decision_t result;
    result       = decision;
    result.valid = decision.valid && decision.action != ACT_DROP;
    return result;
  endfunction

  // A direction after a revalidating walk. A direction looked up takes its
  // new decision. One that the walk did not look up was decided after the
  // slot that the walk read, and keeps that decision only when it is of the
  // new generation. Otherwise the decision is dropped and the direction's
  // next frame is looked up, because a lookup under the lock would keep the
  // key's frames waiting for the ACL share.
  function automatic vfw_dir_decision_t revalidated_decision(
      input vfw_dir_decision_t held, input vfw_dir_decision_t verdict, input logic looked_up,
      input logic generation);
    vfw_dir_decision_t result;
    result = held;
    if (looked_up) begin
      result = stored_decision(verdict);
    end else if (held.generation != generation) begin
      result.valid = 1'b0;
    end
    return result;
  endfunction

  // A slot already of the generation. A decision entry is of it only when
  // each decision it holds is.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic of_generation(input vfw_slot_t slot, input logic generation);
    vfw_dir_decision_t lower;
    vfw_dir_decision_t upper;
    logic              older;
    lower = vfw_dir_decision_t'(slot.lower_dir);
    upper = vfw_dir_decision_t'(slot.upper_dir);
    older = (lower.valid && lower.generation != generation)
        || (upper.valid && upper.generation != generation);
    return slot.generation == generation && !(slot.decision_entry && older);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Helpers
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vfw_timeout_e timeout_index(input vfw_slot_t slot);
    vfw_timeout_e index;
    if (slot.decision_entry) begin
      index = TIMEOUT_STATELESS;
    end else begin
      unique case (vfw_tcp_state_e'(slot.state))
        TCP_ESTABLISHED: index = TIMEOUT_EST;
        TCP_FIN_WAIT, TCP_CLOSING: index = TIMEOUT_FIN;
        TCP_TIME_WAIT, TCP_CLOSED: index = TIMEOUT_CLOSE;
        FLOW_NEW:
        index = (slot.protocol == ProtoIcmp
                                                || slot.protocol == ProtoIcmpV6)
                                               ? TIMEOUT_ICMP : TIMEOUT_UDP_NEW;
        FLOW_ESTABLISHED:
        index = (slot.protocol == ProtoIcmp
                                                || slot.protocol == ProtoIcmpV6)
                                               ? TIMEOUT_ICMP : TIMEOUT_UDP_EST;
        default: index = TIMEOUT_SYN;
      endcase
    end
    return index;
  endfunction

  // Delete reason of an idle connection
  function automatic vfw_delete_e idle_reason(input vfw_slot_t slot);
    logic closed;
    closed = !slot.decision_entry && (vfw_tcp_state_e'(slot.state) == TCP_TIME_WAIT
                                      || vfw_tcp_state_e'(slot.state) == TCP_CLOSED);
    return closed ? DELETE_TCP_CLOSE : DELETE_IDLE;
  endfunction

  // First way of a connection
  function automatic logic first_way(input vfw_slot_t slot);
    return slot.valid && !slot.second_half;
  endfunction

  // Idle past the timeout, modulo the 16-bit timestamp
  function automatic logic idle_past(input vfw_slot_t slot, input logic [TimestampBits-1:0] now,
                                     input logic [TimestampBits-1:0] timeout);
    return TimestampBits'(now - slot.last_seen) > timeout;
  endfunction

  // Normalized key of a connection from its first way and, for IPv6, the
  // second way
  function automatic vfw_key_t slot_key(input vfw_slot_t slot, input vfw_slot_high_t high);
    vfw_key_t key;
    key.zone       = slot.zone;
    key.protocol   = slot.protocol;
    key.ipv6       = slot.ipv6;
    key.lower_addr = mapped(slot.ipv6, slot.lower_addr, high.lower_high);
    key.upper_addr = mapped(slot.ipv6, slot.upper_addr, high.upper_high);
    key.lower_port = slot.lower_port;
    key.upper_port = slot.upper_port;
    return key;
  endfunction

  // Fields that identify a connection across a re-read: valid, shape, key
  // and originator direction. The generation is left out, because a first
  // read can come from a table image older than the connection.
  function automatic logic same_connection(input vfw_slot_t first, input vfw_slot_high_t first_high,
                                           input vfw_slot_t again,
                                           input vfw_slot_high_t again_high);
    logic same;
    same = again.valid && !again.second_half && again.decision_entry == first.decision_entry
        && again.ipv6 == first.ipv6 && again.orig_upper == first.orig_upper
        && slot_key(again, again_high) == slot_key(first, first_high);
    if (first.ipv6) begin
      same &= again_high.valid && again_high.second_half;
    end
    return same;
  endfunction

  // ACL key of one direction of a connection, upper when the upper endpoint
  // sends
  function automatic vfw_acl_key_t direction_key(input vfw_key_t key, input logic upper);
    vfw_acl_key_t acl_key;
    acl_key                            = '0;
    acl_key.ternary.zone               = key.zone;
    acl_key.ternary.protocol           = key.protocol;
    acl_key.ternary.src_addr           = upper ? key.upper_addr : key.lower_addr;
    acl_key.ternary.dst_addr           = upper ? key.lower_addr : key.upper_addr;
    acl_key.ternary.flags[AclFlagIpv6] = key.ipv6;
    acl_key.src_port                   = upper ? key.upper_port : key.lower_port;
    acl_key.dst_port                   = upper ? key.lower_port : key.upper_port;
    return acl_key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
