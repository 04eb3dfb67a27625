// ============================================================================
// vfw_lookup_pkg.sv : lookup path request, record and operation types
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
package vfw_lookup_pkg;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned HandleBits   = 1 + WindowBits;
  localparam int unsigned Handles      = 2 ** HandleBits;
  localparam int unsigned HashBits     = 32;
  localparam int unsigned InflightBits = HandleBits + 1;
  localparam int unsigned HighAddrBits = AddrBits - 32;
  localparam int unsigned TrackerTagBits = 32;
  // verilog_format: on

  // ==========================================================================
  // Lookup request, from the key pipeline to the lookup core
  // ==========================================================================

  // Tracker tag of a key, from the keyed bucket hashes
  typedef logic [TrackerTagBits-1:0] vfw_tag_t;

  // Fields the core needs to decide a frame at any later time
  typedef struct packed {
    logic                     generation;   // policy generation tagged at intake
    logic                     stateless;    // zone mode stateless
    logic                     fragment;     // non-first fragment, never cached
    logic [ZoneBits-1:0]      zone;
    vfw_action_e              no_match;     // zone no-match action
    logic                     zone_mirror;
    logic [BankBits-1:0]      bank1;        // both buckets, for the insert
    logic [BucketRowBits-1:0] row1;
    logic [BankBits-1:0]      bank2;
    logic [BucketRowBits-1:0] row2;
    vfw_tcp_prep_t            seg;          // prepared segment, upper set
  } vfw_frame_rec_t;

  typedef struct packed {
    vfw_handle_t    handle;
    vfw_key_t       key;      // normalized
    logic           upper;    // source is the upper endpoint
    vfw_acl_key_t   acl_key;  // frame orientation
    vfw_frame_rec_t rec;
  } vfw_lookup_req_t;

  // A decision of the lookup path with the generation its lookup was tagged
  // with, which the connection decisions do not carry
  typedef struct packed {
    vfw_decision_t decision;
    logic          tag_generation;
  } vfw_lookup_decision_t;

  // ==========================================================================
  // Second way of an IPv6 connection
  // ==========================================================================

  // The four leading flags sit where vfw_slot_t has them
  typedef struct packed {
    logic                    valid;
    logic                    decision_entry;
    logic                    ipv6;
    logic                    second_half;
    logic [59:0]             spare;
    logic [HighAddrBits-1:0] lower_high;
    logic [HighAddrBits-1:0] upper_high;
  } vfw_slot_high_t;

  // Bucket read of a new entry
  typedef struct packed {
    logic [TrackerBits-1:0]   entry;
    vfw_handle_t              handle;
    logic                     may_open;
    vfw_key_t                 key;
    logic [BankBits-1:0]      bank1;
    logic [BucketRowBits-1:0] row1;
    logic [BankBits-1:0]      bank2;
    logic [BucketRowBits-1:0] row2;
  } vfw_read_t;

  // ==========================================================================
  // State stage operations
  // ==========================================================================

  typedef enum logic [2:0] {
    OP_CHECK     = 3'd0,  // lookup of a resident entry
    OP_RESOLVE   = 3'd1,  // bucket reads of a new entry compared
    OP_ACL       = 3'd2,  // ACL answer for a first frame or an uncached frame
    OP_INSERTED  = 3'd3,  // insert answer
    OP_APPLY     = 3'd4,  // end of frame of a checked frame
    OP_POP       = 3'd5,  // next waiting frame of a resolved entry
    OP_WRITEBACK = 3'd6,  // entry idle and changed
    OP_ATTACH    = 3'd7   // sweeper order to an attached entry
  } vfw_state_op_e;

  // Entry life
  typedef enum logic [2:0] {
    PHASE_FREE     = 3'd0,
    PHASE_READ     = 3'd1,  // bucket reads outstanding
    PHASE_ACL      = 3'd2,  // waiting for the ACL or the insert
    PHASE_RESIDENT = 3'd3,  // holds the connection state
    PHASE_DROPPED  = 3'd4,  // first frame dropped, waiting frames handed out
    PHASE_DOOMED   = 3'd5,  // slot being deleted, waiting frames dropped
    PHASE_SWEEP    = 3'd6   // key locked by the sweeper, frames wait
  } vfw_entry_phase_e;

  // Bucket compare result
  typedef struct packed {
    logic [TrackerBits-1:0]   entry;
    vfw_handle_t              handle;
    logic                     may_open;  // a miss that can open a connection
    logic                     hit;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    vfw_slot_t                slot;
  } vfw_resolve_t;

  // ACL answer with what the request carried
  typedef struct packed {
    vfw_handle_t            handle;
    logic                   has_entry;
    logic                   existing;
    logic [TrackerBits-1:0] entry;
    vfw_acl_key_t           acl_key;
    logic                   upper;
    vfw_acl_rsp_t           rsp;
  } vfw_acl_result_t;

  // Frame waiting for the ACL
  typedef struct packed {
    vfw_handle_t            handle;
    logic                   has_entry;
    logic                   existing;   // the entry holds a decision entry
    logic [TrackerBits-1:0] entry;
  } vfw_acl_wait_t;

  // Insert with what its answer needs
  typedef struct packed {
    vfw_handle_t              handle;
    logic [TrackerBits-1:0]   entry;
    logic                     cancelled;
    logic [1:0][SlotBits-1:0] data;
  } vfw_insert_info_t;

  // Insert answer with what the request carried
  typedef struct packed {
    vfw_handle_t              handle;
    logic [TrackerBits-1:0]   entry;
    logic [1:0][SlotBits-1:0] data;
    logic                     cancelled;  // dropped from the queue by a flush
    logic                     written;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
  } vfw_inserted_t;

  // State copy of an entry: the connection's first way, the second way's
  // address bits for its create event, where it sits, and whether it is
  // still provisional
  typedef struct packed {
    logic                     provisional;
    logic                     doomed;
    logic                     revalidated;  // doomed by a revalidating walk
    logic [InflightBits-1:0]  originators;  // originator frames in flight
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic [HighAddrBits-1:0]  lower_high;
    logic [HighAddrBits-1:0]  upper_high;
    vfw_slot_t                slot;
  } vfw_entry_copy_t;

  // ACL answer of a reopening SYN whose last beat is still to come, held for
  // the update at that beat
  typedef struct packed {
    logic [WindowBits-1:0]  index;
    logic [TrackerBits-1:0] entry;
    logic                   generation;
    logic                   rule_valid;
    logic [RuleBits-1:0]    rule;
    vfw_action_e            action;
    logic                   mirror;
  } vfw_reopen_t;

  // Decision of one direction of a decision entry, in the place of that
  // direction's TCP fields
  typedef struct packed {
    logic                valid;
    vfw_action_e         action;
    logic                mirror;
    logic                rule_valid;
    logic [RuleBits-1:0] rule;
    logic                generation;
    logic [35:0]         spare;
  } vfw_dir_decision_t;

  // Frame that finished its last beat while its update was pending
  typedef struct packed {
    vfw_handle_t            handle;
    logic [TrackerBits-1:0] entry;
    logic                   error;
    logic                   noop;
  } vfw_apply_t;

  // One operation taken by the state stage
  typedef struct packed {
    vfw_state_op_e            kind;
    logic [TrackerBits-1:0]   entry;
    logic                     has_entry;
    vfw_handle_t              handle;
    vfw_frame_rec_t           rec;                   // check only, read from the RAM otherwise
    vfw_resolve_t             resolve;
    vfw_acl_result_t          acl;
    vfw_inserted_t            inserted;
    logic                     pop_dropped;
    logic                     pop_doomed;
    vfw_reason_e              pop_reason;
    logic                     pop_first_upper;
    logic                     pop_first_generation;
    logic                     pop_rule_valid;
    logic [RuleBits-1:0]      pop_rule;
    logic                     apply_error;
    logic                     apply_noop;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
  } vfw_state_req_t;

  // Change of one entry made by the state stage, applied by the tracker
  typedef struct packed {
    logic                     valid;
    logic [TrackerBits-1:0]   entry;
    logic                     done;              // one frame of the entry finished
    logic                     pop;               // head of the waiting list taken
    logic                     set_phase;
    vfw_entry_phase_e         phase;
    logic                     set_first;         // new first frame
    vfw_handle_t              first;
    logic                     first_upper;
    logic                     first_generation;
    vfw_reason_e              drop_reason;       // with PHASE_DROPPED
    logic                     drop_rule_valid;
    logic [RuleBits-1:0]      drop_rule;
    logic                     set_location;
    logic [BankBits-1:0]      bank;
    logic [BucketRowBits-1:0] row;
    logic [WayBits-1:0]       way;
    logic                     changed;           // state copy written
    logic                     clean;             // state copy equals the slot
    logic                     writeback;         // write-back issued
    logic                     resolved_hit;      // no longer held by a miss
  } vfw_entry_cmd_t;

  // ==========================================================================
  // Slot, TCP state and decision helpers
  // ==========================================================================

  // The helpers below read only some fields of their arguments
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vfw_tcp_state_t slot_state(input vfw_slot_t slot);
    vfw_tcp_state_t state;
    state.state          = vfw_tcp_state_e'(slot.state);
    state.orig_upper     = slot.orig_upper;
    state.wscale_offered = slot.spare[3];
    state.fin_upper      = slot.spare[2];
    state.lower_raw      = slot.spare[1];
    state.upper_raw      = slot.spare[0];
    state.lower          = slot.lower_dir;
    state.upper          = slot.upper_dir;
    return state;
  endfunction

  function automatic vfw_slot_t with_state(input vfw_slot_t slot, input vfw_tcp_state_t state);
    vfw_slot_t next;
    next            = slot;
    next.state      = state.state;
    next.orig_upper = state.orig_upper;
    next.spare      = {state.wscale_offered, state.fin_upper, state.lower_raw, state.upper_raw};
    next.lower_dir  = state.lower;
    next.upper_dir  = state.upper;
    return next;
  endfunction

  // An ICMP key need not hold the {type, code} of a direction, so that of a
  // direction's first frame is kept in the direction's window field for the
  // commit walk's lookups. Only TCP uses the field otherwise, and in a
  // decision it lies in the spare bits.
  function automatic logic icmp_protocol(input logic [7:0] protocol);
    return protocol == ProtoIcmp || protocol == ProtoIcmpV6;
  endfunction

  // Echo types
  // verilog_format: off
  localparam logic [7:0] IcmpEchoRequest  = 8'd8;
  localparam logic [7:0] IcmpEchoReply    = 8'd0;
  localparam logic [7:0] Icmp6EchoRequest = 8'd128;
  localparam logic [7:0] Icmp6EchoReply   = 8'd129;
  // verilog_format: on

  // An ICMP key has its source lower, except that an echo reply's
  // destination (the requester) is lower with {request type, code} as its
  // port and its source (the responder) upper with the identifier. A
  // non-first fragment carries no ICMP header, so it is never a reply.
  function automatic logic echo_reply(input logic [7:0] protocol,
                                      input logic [L4PortBits-1:0] source, input logic non_first);
    logic [7:0] kind;
    kind = source[L4PortBits-1-:8];
    return !non_first && ((protocol == ProtoIcmp && kind == IcmpEchoReply)
        || (protocol == ProtoIcmpV6 && kind == Icmp6EchoReply));
  endfunction

  function automatic logic [7:0] echo_request_type(input logic [7:0] protocol);
    return (protocol == ProtoIcmpV6) ? Icmp6EchoRequest : IcmpEchoRequest;
  endfunction

  // No other ICMP key has the request type in its lower port
  function automatic logic echo_key(input logic [7:0] protocol,
                                    input logic [L4PortBits-1:0] lower_port);
    return icmp_protocol(protocol) && lower_port[L4PortBits-1-:8] == echo_request_type(protocol);
  endfunction

  function automatic vfw_dir_state_t with_icmp_source(input vfw_dir_state_t dir,
                                                      input logic [L4PortBits-1:0] source);
    vfw_dir_state_t next;
    next        = dir;
    next.window = source;
    return next;
  endfunction

  function automatic logic [AddrBits-1:0] mapped(input logic ipv6, input logic [31:0] low,
                                                 input logic [HighAddrBits-1:0] high);
    return ipv6 ? {high, low} : {80'd0, 16'hFFFF, low};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision of a frame against a connection
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vfw_lookup_decision_t connection_decision(
      input vfw_handle_t frame, input vfw_frame_rec_t record, input vfw_slot_t slot,
      input vfw_source_e source);
    vfw_lookup_decision_t result;
    result                     = '0;
    result.tag_generation      = record.generation;
    result.decision.handle     = frame;
    result.decision.action     = slot.action;
    result.decision.mirror     = (slot.mirror || record.zone_mirror) && slot.action == ACT_FORWARD;
    result.decision.reason     = DROP_NONE;
    result.decision.source     = source;
    result.decision.zone       = record.zone;
    result.decision.rule_valid = slot.rule_valid;
    result.decision.rule       = slot.rule;
    result.decision.generation = slot.generation;
    return result;
  endfunction

  function automatic vfw_lookup_decision_t drop_decision(
      input vfw_handle_t frame, input vfw_frame_rec_t record, input vfw_reason_e reason,
      input vfw_source_e source);
    vfw_lookup_decision_t result;
    result                     = '0;
    result.tag_generation      = record.generation;
    result.decision.handle     = frame;
    result.decision.action     = ACT_DROP;
    result.decision.reason     = reason;
    result.decision.source     = source;
    result.decision.zone       = record.zone;
    result.decision.generation = record.generation;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision of a frame by its direction of a decision entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vfw_lookup_decision_t entry_decision(
      input vfw_handle_t frame, input vfw_frame_rec_t record, input vfw_dir_decision_t direction);
    vfw_lookup_decision_t result;
    result = '0;
    result.tag_generation = record.generation;
    result.decision.handle = frame;
    result.decision.action = direction.action;
    result.decision.mirror     = (direction.mirror || record.zone_mirror)
        && direction.action == ACT_FORWARD;
    result.decision.reason = (direction.action == ACT_DROP) ? DROP_ACL_DENY : DROP_NONE;
    result.decision.source = direction.rule_valid ? SRC_RULE : SRC_DEFAULT;
    result.decision.zone = record.zone;
    result.decision.rule_valid = direction.rule_valid;
    result.decision.rule = direction.rule;
    result.decision.generation = direction.generation;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
/* verilator lint_on UNUSEDPARAM */
