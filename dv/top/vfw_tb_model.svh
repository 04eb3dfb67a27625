// ============================================================================
// vfw_tb_model.svh : transaction-level reference model of the engine
// ============================================================================

// The release under test has the lookup path, so the table becomes ready
// once the walk after reset has ended and the loader has written its tables
localparam bit VfwTbLookupBuilt = 1;

// The register chapter of the release maps the lookup path's registers
localparam bit VfwTbLookupRegisters = 1;

// The release has the sweeper's commit walk. Without it a keep commit leaves
// every connection's rule and generation as they were, and the model leaves
// them unchecked after a commit instead of expecting the retag.
localparam bit VfwTbWalkBuilt = 1;

// Walk over every table row after reset, one row of each bank per cycle.
// The loader's tables take longer, about 10,000 cycles at full size, which
// the model takes as at most 20,000.
localparam int VfwTbWalkCycles  = VfwCfgDefault.buckets / Banks;
localparam int VfwTbReadyCycles = 20000;

// ============================================================================
// Decision as the model makes it
// ============================================================================

typedef struct {
  vfw_action_e  action;
  bit           mirror;
  vfw_reason_e  reason;
  vfw_source_e  source;
  bit [3:0]     zone;
  bit           rule_valid;
  int           rule;
  bit           generation;
} vfw_tb_decision_t;

// ============================================================================
// Connection key fields
// ============================================================================

// Echo request or reply, by protocol number whatever the IP version. The
// type is the high byte of the source port, and a frame without a parsed
// L4 header (a non-first fragment) is no echo.
function automatic bit vfw_tb_echo(vfw_tb_desc_t d, output bit reply);
  bit [7:0] kind = d.src_port[15:8];
  reply = 0;
  if (!d.l4_valid) return 0;
  if (d.protocol == ProtoIcmp && kind inside {8'd8, 8'd0}) begin
    reply = (kind == 8'd0);
    return 1;
  end
  if (d.protocol == ProtoIcmpV6 && kind inside {8'd128, 8'd129}) begin
    reply = (kind == 8'd129);
    return 1;
  end
  return 0;
endfunction

// Endpoints {address, port} of a frame's key, and whether its source is the
// upper one. ICMP and ICMPv6 keys are ordered by role, never by value. An
// echo key holds the requester with {request type, code}, then the responder
// with the identifier. Any other message, a non-first fragment included,
// holds its source with {type, code} (zero for a fragment), then its
// destination with zero.
function automatic void vfw_tb_key_ends(vfw_tb_desc_t d, output bit [143:0] lower,
                                        output bit [143:0] upper, output bit from_upper);
  bit [143:0] src = {d.src_addr, d.src_port};
  bit [143:0] dst = {d.dst_addr, d.dst_port};
  bit         reply;
  if (vfw_tb_echo(d, reply)) begin
    bit [7:0] request = (d.protocol == ProtoIcmp) ? 8'd8 : 8'd128;
    lower      = {reply ? d.dst_addr : d.src_addr, request, d.src_port[7:0]};
    upper      = {reply ? d.src_addr : d.dst_addr, d.dst_port};
    from_upper = reply;
    return;
  end
  if (d.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
    lower      = {d.src_addr, d.l4_valid ? d.src_port : 16'h0};
    upper      = {d.dst_addr, 16'h0};
    from_upper = 0;
    return;
  end
  from_upper = (src > dst);
  lower      = from_upper ? dst : src;
  upper      = from_upper ? src : dst;
endfunction

// {type, code} kept for the other direction of a new ICMP key until one of
// its frames gives it a decision: the echo counterpart of the same code.
// The key of any other message takes frames from its source alone, so its
// other direction keeps zero.
function automatic bit [15:0] vfw_tb_answer_type_code(vfw_tb_desc_t d);
  bit reply;
  if (!vfw_tb_echo(d, reply)) return 16'h0;
  if (d.protocol == ProtoIcmp) return {reply ? 8'd8 : 8'd0, d.src_port[7:0]};
  return {reply ? 8'd128 : 8'd129, d.src_port[7:0]};
endfunction

// ============================================================================
// Rules and connections
// ============================================================================

class vfw_rule;
  bit [3:0]    zone_value, zone_mask;
  bit [7:0]    proto_value, proto_mask;
  bit [127:0]  src_value, src_mask;
  bit [127:0]  dst_value, dst_mask;
  bit [3:0]    flags_value, flags_mask;
  bit [15:0]   sport_lo = 0, sport_hi = 16'hffff;
  bit [15:0]   dport_lo = 0, dport_hi = 16'hffff;
  vfw_action_e action = ACT_FORWARD;
  bit          mirror;

  function bit hit(vfw_tb_desc_t d, bit [3:0] flags);
    if (((d.zone ^ zone_value) & zone_mask) != 0) return 0;
    if (((d.protocol ^ proto_value) & proto_mask) != 0) return 0;
    if (((d.src_addr ^ src_value) & src_mask) != 0) return 0;
    if (((d.dst_addr ^ dst_value) & dst_mask) != 0) return 0;
    if (((flags ^ flags_value) & flags_mask) != 0) return 0;
    if (d.src_port < sport_lo || d.src_port > sport_hi) return 0;
    if (d.dst_port < dport_lo || d.dst_port > dport_hi) return 0;
    return 1;
  endfunction
endclass

typedef enum int {
  TCP_SYN_SENT,
  TCP_SYN_RECV,
  TCP_ESTABLISHED,
  TCP_FIN_WAIT,
  TCP_CLOSING,
  TCP_TIME_WAIT,
  TCP_CLOSED,
  PSEUDO_NEW,
  PSEUDO_ESTABLISHED
} vfw_tb_conn_state_e;

typedef struct {
  bit [31:0] isn;
  bit [31:0] edge_seq;
  bit [15:0] window;
  bit [3:0]  scale;
  bit        scale_seen;
  bit        syn_window;
} vfw_tb_dir_t;

class vfw_conn;
  bit                 stateless;
  bit                 originator_upper;
  vfw_tb_conn_state_e state;
  vfw_tb_dir_t        dir[2];
  bit                 fin_upper;
  bit                 first_fin_upper;
  int                 rule;
  bit                 rule_valid;
  bit                 generation;
  vfw_action_e        action;
  bit                 mirror;
  longint             last_seen;
  // Stateless entries: one decision per direction
  bit                 has_decision[2];
  vfw_tb_decision_t   decision[2];
  // Provisional until a frame of the originator direction commits
  bit                 provisional;
  int                 originators_in_flight;
  // Commits made before the connection was created
  int                 epoch;
  bit                 ipv6;
  // Originator's first frame, looked up again by a revalidating commit
  vfw_tb_desc_t       orig_desc;
  // ICMP: {type, code} of the frame that gave each direction its decision
  bit [15:0]          kept_type_code[2];
  bit                 doomed;
  // The revalidate delete record of a doomed connection has been seen
  bit                 deleted_seen;
  // Decision a revalidating walk gives the connection when it reaches it,
  // and for a doomed one the denial of its originator direction
  bit                 reval_pending;
  vfw_tb_decision_t   reval;
  // Stateless entries: the new decision of each direction that held one
  bit                 reval_dir_valid[2];
  vfw_tb_decision_t   reval_dir[2];
  // The connection as it was before a reopening SYN, restored when every
  // originator frame of the reopen ends in error
  vfw_conn            before_reopen;
  // Last beat of the reopening SYN whose restart is pending
  longint             restart_at;
  // Latest last beat of the frames that reached the connection
  longint             last_end;
  // Stateless entries: a direction decided while a commit's walk was due,
  // which the walk may not have read, and after a keep walk the outcome
  // that a read would have given, when it differs
  bit                 late[2];
  bit                 judged_open[2];
  vfw_tb_decision_t   judged[2];

  function vfw_conn clone();
    vfw_conn other = new();
    other.stateless        = stateless;
    other.originator_upper = originator_upper;
    other.state            = state;
    other.dir              = dir;
    other.fin_upper        = fin_upper;
    other.first_fin_upper  = first_fin_upper;
    other.rule             = rule;
    other.rule_valid       = rule_valid;
    other.generation       = generation;
    other.action           = action;
    other.mirror           = mirror;
    other.last_seen        = last_seen;
    other.has_decision     = has_decision;
    other.decision         = decision;
    other.provisional      = provisional;
    other.epoch            = epoch;
    other.ipv6             = ipv6;
    other.orig_desc        = orig_desc;
    other.kept_type_code   = kept_type_code;
    other.doomed           = doomed;
    other.deleted_seen     = deleted_seen;
    other.reval_pending    = reval_pending;
    other.reval            = reval;
    other.reval_dir_valid  = reval_dir_valid;
    other.reval_dir        = reval_dir;
    other.restart_at       = restart_at;
    other.last_end         = last_end;
    other.late             = late;
    other.judged_open      = judged_open;
    other.judged           = judged;
    return other;
  endfunction
endclass

// A TCP check of the last few cycles, which a later frame of the other port
// may still reach (interface section 7.7, rule 10)
typedef struct {
  vfw_frame         frame;
  string            key;
  bit               upper;
  vfw_tb_desc_t     desc;
  vfw_conn          state;
  bit               ok;
  vfw_tb_decision_t decision;
} vfw_tb_check_t;

// A decided frame whose state update waits for its last beat
typedef struct {
  longint       at;
  int           port;
  string        key;
  bit           upper;
  vfw_tb_desc_t desc;
  bit           error;
  bit           creates;
  bit           originator;
} vfw_tb_commit_t;

// ============================================================================
// Model
// ============================================================================

typedef class vfw_stats_model;

class vfw_model;
  vfw_zone_cfg_t    zone_cfg[Zones];
  vfw_zone_map_t    zone_map[Ports];
  bit               fail_open;
  bit               revalidate;
  vfw_overflow_e    overflow;
  bit               table_ready;
  bit               generation;
  vfw_rule          rules[2][$];
  int               rule_slot[2][$];
  vfw_conn          conns[string];
  vfw_tb_commit_t   commits[$];
  int               conn_limit = VfwCfgDefault.buckets * Ways;
  // A frame whose first beat lies between ready_at and ready_by may meet
  // the table not ready or ready
  longint           ready_at = longint'(1) << 62;
  longint           ready_by = longint'(1) << 62;
  vfw_parse_model   parser;

  // Outcomes left open by the specification: further decisions for the frame
  // just decided, and the conditions under which they are offered
  vfw_tb_decision_t alts[$];
  bit               retag_open;
  // Open outcomes found later for frames already decided
  vfw_frame         late_frames[$];
  vfw_tb_decision_t late_alts[$];
  vfw_tb_check_t    recent[$];
  bit               busy_possible;
  bit               busy_port[Ports];
  // A hit may also find no tracker entry free, when both ports' misses
  // hold theirs (interface sections 4.3 and 12)
  bit               busy_hits;
  // The frame being decided may find its reorder window full, as the
  // scoreboard allows for its port
  bit               window_open;
  // Connections held from which any insert may find both buckets full: two
  // full buckets hold at least four connections (two IPv6 pairs each)
  int               full_threshold = 4;

  // Commit window. While it is open a frame may be tagged with either
  // generation, because its lookup starts some cycles after its first beat.
  bit               commit_open;
  int               commits_made;
  // The walk retags connections once LOAD_STATUS shows the commit drained.
  // Tests of the walk set it whatever the release.
  bit               walk_built = VfwTbWalkBuilt;

  // New connections whose existence depends on the generation their first
  // frame took, resolved from what the frame did at the ports
  vfw_frame         open_create[string];
  bit               open_create_ipv6[string];
  // Connections of the model whose insert is open
  int               open_held;
  // A flush is running: every frame of the lookup path may meet the table
  // not ready, and a connection may already be gone
  bit               flushing;
  // Event records the statistics tests expect, when they set it
  vfw_stats_model   stats;
  // Last beat of the errored frame that deleted each provisional connection.
  // The specification does not bound the delete, so frames of the key up to
  // delete_window cycles later may still meet it and be dropped as not_ready.
  longint           deleted_at[string];
  int               delete_window = 64;
  // Keys whose revalidate delete record came while the walk ran. A copy that
  // frames hold in the tracker is deleted only once their last beats are in,
  // and the specification does not bound that delete, so a frame of the key
  // that starts up to delete_window cycles after the last of those beats may
  // still be dropped as revalidated. The walk's end closes the window.
  longint           doomed_until[string];
  // Reopened connections whose create event may repeat a live key's
  int               reopen_creates;
  // A hit on a stateless decision refreshes the entry's last-seen tick,
  // because aging counts idle time (interface section 7.10)
  bit               stateless_refresh = 1;

  function new();
    parser = new();
    reset();
  endfunction

  // Register values after reset: every zone bypass, non-IP forward, no-match
  // drop, untagged and default zone 0, no VLAN entries, fail-closed.
  virtual function void reset();
    foreach (zone_cfg[z]) zone_cfg[z] = '{mode: ZONE_BYPASS, non_ip_action: ACT_FORWARD,
                                         no_match_action: ACT_DROP, mirror: 1'b0};
    foreach (zone_map[p]) zone_map[p] = '0;
    fail_open   = 0;
    revalidate  = 0;
    overflow    = OVERFLOW_REFUSE;
    table_ready = 0;
    ready_at    = longint'(1) << 62;
    ready_by    = longint'(1) << 62;
    generation  = 0;
    commit_open = 0;
    commits_made = 0;
    busy_possible = 0;
    busy_hits     = 0;
    busy_port     = '{0, 0};
    foreach (rules[g]) begin
      rules[g].delete();
      rule_slot[g].delete();
    end
    conns.delete();
    recreate_open.delete();
    open_held = 0;
    flushing  = 0;
    deleted_at.delete();
    doomed_until.delete();
    reopen_creates = 0;
    commits.delete();
    open_create.delete();
    open_create_ipv6.delete();
    if (stats != null) stats.reset();
  endfunction

  function void offer(vfw_tb_decision_t alt);
    alts.push_back(alt);
  endfunction

  // Normalized as a decision is: mirror only on forward, from the zone too
  function vfw_tb_decision_t finish_decision(vfw_tb_decision_t r, vfw_zone_cfg_t z);
    if (r.action == ACT_FORWARD && z.mirror) r.mirror = 1;
    if (r.action != ACT_FORWARD) r.mirror = 0;
    return r;
  endfunction

  // Ready as STATUS showed it to a test, or by the time of the walk
  function bit ready_for(longint first_cycle);
    return table_ready || (VfwTbLookupBuilt && first_cycle >= ready_at);
  endfunction

  function bit ready_surely(longint first_cycle);
    return table_ready || (VfwTbLookupBuilt && first_cycle >= ready_by);
  endfunction

  function vfw_tb_desc_t parse(vfw_frame f);
    return parser.parse(f, zone_map[f.port]);
  endfunction

  // ==========================================================================
  // Rules 1 to 5 of the decision list, then the lookup path
  // ==========================================================================

  function vfw_tb_decision_t decide(vfw_frame f, output vfw_tb_desc_t d);
    vfw_tb_decision_t r;
    vfw_zone_cfg_t    z;
    alts.delete();
    retag_open = 0;
    settle(f.first_cycle);
    d = parse(f);
    z = zone_cfg[d.zone];
    r = '{action: ACT_FORWARD, mirror: 0, reason: DROP_NONE, source: SRC_BYPASS, zone: d.zone,
          rule_valid: 0, rule: 0, generation: generation};
    if (z.mode == ZONE_BYPASS) begin
      r.source = SRC_BYPASS;
    end else if (d.status == PARSE_NON_IP) begin
      r.source = SRC_NON_IP;
      r.action = z.non_ip_action;
      if (r.action == ACT_DROP) r.reason = DROP_NON_IP;
    end else if (d.status == PARSE_MALFORMED) begin
      r.action = ACT_DROP;
      r.reason = DROP_MALFORMED;
      r.source = SRC_FAIL_MODE;
    end else if (d.status == PARSE_TOO_DEEP) begin
      r.source = SRC_FAIL_MODE;
      if (!fail_open) begin
        r.action = ACT_DROP;
        r.reason = DROP_TOO_DEEP;
      end
    end else if (!ready_for(f.first_cycle)) begin
      r.source = SRC_FAIL_MODE;
      if (!fail_open) begin
        r.action = ACT_DROP;
        r.reason = DROP_NOT_READY;
      end
    end else begin
      r = lookup(f, d, z);
      if ((!table_ready && f.first_cycle < ready_by) || flushing) begin
        vfw_tb_decision_t walking = r;
        walking.source = SRC_FAIL_MODE;
        walking.rule_valid = 0;
        walking.rule = 0;
        walking.generation = generation;
        walking.action = fail_open ? ACT_FORWARD : ACT_DROP;
        walking.reason = fail_open ? DROP_NONE : DROP_NOT_READY;
        offer(walking);
      end
    end

    // Decisions made without the ACL still report the generation in force
    if (commit_open && !(r.source inside {SRC_RULE, SRC_DEFAULT, SRC_CONN})) begin
      vfw_tb_decision_t other = r;
      other.generation = !r.generation;
      offer(other);
    end
    r = finish_decision(r, z);
    foreach (alts[i]) alts[i] = finish_decision(alts[i], z);
    return r;
  endfunction

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  function string key_of(vfw_tb_desc_t d, output bit upper);
    bit [143:0] lower_end, upper_end;
    vfw_tb_key_ends(d, lower_end, upper_end, upper);
    return $sformatf("%0h/%0h/%0h/%0h", d.zone, d.protocol, lower_end, upper_end);
  endfunction

  function bit [3:0] acl_flags(vfw_tb_desc_t d);
    bit [3:0] flags = '0;
    flags[AclFlagIpv6]     = d.ipv6;
    flags[AclFlagFirst]    = (d.frag == FRAG_FIRST);
    flags[AclFlagNonFirst] = (d.frag == FRAG_NONFIRST);
    return flags;
  endfunction

  // First matching member of one generation, lowest slot first
  function vfw_tb_decision_t acl_in(vfw_tb_desc_t d, vfw_zone_cfg_t z, bit gen);
    vfw_tb_decision_t r;
    bit [3:0]         flags = acl_flags(d);
    r = '{action: z.no_match_action, mirror: 0, reason: DROP_NONE, source: SRC_DEFAULT,
          zone: d.zone, rule_valid: 0, rule: 0, generation: gen};
    for (int i = 0; i < rules[gen].size(); i++) begin
      if (rules[gen][i].hit(d, flags)) begin
        r.action     = rules[gen][i].action;
        r.mirror     = rules[gen][i].mirror;
        r.source     = SRC_RULE;
        r.rule_valid = 1;
        r.rule       = rule_slot[gen][i];
        break;
      end
    end
    if (r.action == ACT_DROP) r.reason = DROP_ACL_DENY;
    return r;
  endfunction

  // The generation in force, and inside a commit window the other one too
  function vfw_tb_decision_t acl(vfw_tb_desc_t d, vfw_zone_cfg_t z);
    vfw_tb_decision_t r = acl_in(d, z, generation);
    if (commit_open) offer(acl_in(d, z, !generation));
    return r;
  endfunction

  // Whether the other generation's decision would also create the connection
  function bit other_creates(vfw_tb_desc_t d, vfw_zone_cfg_t z);
    return acl_in(d, z, !generation).action != ACT_DROP;
  endfunction

  // A miss that finds no tracker entry or ACL queue room is dropped as
  // classifier_busy when fail-closed, and forwarded by the fail mode when
  // fail-open
  function void offer_busy(vfw_frame f, vfw_tb_decision_t r);
    vfw_tb_decision_t busy = r;
    if (!(busy_possible || busy_port[f.port])) return;
    busy.mirror     = 0;
    busy.source     = SRC_FAIL_MODE;
    busy.rule_valid = 0;
    busy.rule       = 0;
    busy.action     = fail_open ? ACT_FORWARD : ACT_DROP;
    busy.reason     = fail_open ? DROP_NONE : DROP_CLASSIFIER_BUSY;
    offer(busy);
  endfunction

  function bit plain_syn(vfw_tb_desc_t d);
    return d.tcp_flags[TcpSyn] && !d.tcp_flags[TcpAck] && !d.tcp_flags[TcpRst] &&
           !d.tcp_flags[TcpFin];
  endfunction

  function vfw_tb_decision_t lookup(vfw_frame f, vfw_tb_desc_t d, vfw_zone_cfg_t z);
    vfw_tb_decision_t r;
    string            key;
    bit               upper;
    vfw_conn          c;
    bit               still_doomed;

    // Non-first fragments go to the ACL with zero ports, never cached
    if (d.frag == FRAG_NONFIRST) begin
      d.src_port = 0;
      d.dst_port = 0;
      r = acl(d, z);
      offer_busy(f, r);
      if (stats != null && r.action == ACT_DROP) stats.denied(f, d, r, 1);
      return r;
    end
    before_lookup(f, d);

    key = key_of(d, upper);
    if (deleted_at.exists(key) && f.first_cycle <= deleted_at[key] + delete_window) begin
      vfw_tb_decision_t gone = '{action: ACT_DROP, mirror: 0, reason: DROP_NOT_READY,
                                 source: SRC_FAIL_MODE, zone: d.zone, rule_valid: 0, rule: 0,
                                 generation: generation};
      offer(gone);
    end
    if (conns.exists(key)) begin
      c = conns[key];
      if (f.first_cycle + f.beats() - 1 > c.last_end) c.last_end = f.first_cycle + f.beats() - 1;
      if (c.stateless && c.doomed && c.deleted_seen) begin
        forget(key);
        return lookup(f, d, z);
      end
      if (c.stateless) begin
        if (c.has_decision[upper]) begin
          r = c.decision[upper];
          // The keep walk retags the entry at a time the ports do not show
          if (c.epoch != commits_made && !revalidate) begin
            retag_open = 1;
            offer(walked_decision(r));
            if (c.late[upper]) offer(retagged(r));
          end
          if (c.judged_open[upper]) offer(c.judged[upper]);
          if (c.doomed) stateless_doomed(f, d, z, c);
          else if (c.reval_pending && c.reval_dir_valid[upper]) begin
            offer(c.reval_dir[upper]);
            if (stats != null && c.reval_dir[upper].action == ACT_DROP)
              stats.denied(f, d, c.reval_dir[upper], 1);
          end else if (late_decision(c, upper)) begin
            vfw_tb_decision_t fresh = acl_in(d, z, c.reval.generation);
            offer(fresh);
            if (stats != null && fresh.action == ACT_DROP) stats.denied(f, d, fresh, 1);
          end
          if (busy_hits) offer_busy(f, r);
          touched(key, c, f, stateless_refresh);
          return r;
        end
        if (c.doomed) stateless_doomed(f, d, z, c);
        // Only an allowed direction keeps its decision
        r = acl(d, z);
        offer_busy(f, r);
        if (stats != null && r.action == ACT_DROP) stats.denied(f, d, r, 0);
        if (r.action != ACT_DROP) begin
          c.has_decision[upper]   = 1;
          c.decision[upper]       = r;
          c.kept_type_code[upper] = d.src_port;
          c.late[upper]           = commit_open || c.epoch != commits_made;
          c.judged_open[upper]    = 0;
        end
        return r;
      end
      return conn_hit(f, key, c, d, upper);
    end

    // Miss
    if (recreate_open.exists(key)) foreach (recreate_open[key][i]) offer(recreate_open[key][i]);
    still_doomed = offer_still_doomed(f, key, d);
    if (z.mode == ZONE_STATEFUL && d.protocol == ProtoTcp && !plain_syn(d)) begin
      r = '{action: ACT_DROP, mirror: 0, reason: DROP_TCP_NO_CONN, source: SRC_CONN,
            zone: d.zone, rule_valid: 0, rule: 0, generation: generation};
      return r;
    end
    r = acl(d, z);

    // A new flow whose first frame may take either generation creates its
    // connection only under the generation that allows it
    if (commit_open && (r.action != ACT_DROP) != other_creates(d, z)) begin
      open_create[key]      = f;
      open_create_ipv6[key] = d.ipv6;
    end

    offer_busy(f, r);
    if (stats != null && r.action == ACT_DROP) stats.denied(f, d, r, still_doomed);
    if (r.action == ACT_DROP) return r;
    if (stats != null && stats.refuses(d)) begin
      r.action = ACT_DROP;
      r.reason = DROP_ADMISSION;
      r.mirror = 0;
      return r;
    end
    if (insert_refused(f, d, r)) return r;
    c = new();
    c.stateless        = (z.mode == ZONE_STATELESS);
    c.originator_upper = upper;
    c.rule             = r.rule;
    c.rule_valid       = r.rule_valid;
    c.generation       = r.generation;
    c.action           = r.action;
    c.mirror           = r.mirror;
    c.provisional           = !c.stateless;
    c.originators_in_flight = 1;
    c.epoch                 = commits_made;
    c.ipv6                  = d.ipv6;
    c.orig_desc             = d;
    c.last_end              = f.first_cycle + f.beats() - 1;
    c.kept_type_code[upper]  = d.src_port;
    c.kept_type_code[!upper] = vfw_tb_answer_type_code(d);
    if (c.stateless) begin
      c.has_decision[upper] = 1;
      c.decision[upper]     = r;
    end else if (d.protocol == ProtoTcp) begin
      c.state                  = TCP_SYN_SENT;
      c.dir[upper].isn         = d.seq;
      c.dir[upper].edge_seq    = d.seq + 1 + d.payload_len;
      c.dir[upper].window      = d.window;
      c.dir[upper].scale       = d.wscale;
      c.dir[upper].scale_seen  = d.wscale_valid;
      c.dir[upper].syn_window  = 1;
    end else begin
      c.state = PSEUDO_NEW;
    end
    conns[key] = c;
    recreate_open.delete(key);
    // A create with a drop left open exists only if its frame left, and so
    // does one whose frame may find its reorder window full, since such a
    // frame is not received at all (interface section 3.1)
    begin
      bit vanish = window_open;
      foreach (alts[i]) if (alts[i].action == ACT_DROP) vanish = 1;
      if (vanish && !open_create.exists(key)) begin
        open_create[key]      = f;
        open_create_ipv6[key] = d.ipv6;
        open_held++;
      end
    end
    if (!c.stateless) schedule(f, key, upper, d, 1, 1);
    touched(key, c, f, 1);
    return r;
  endfunction

  // Admission and overflow of an allowed miss: true with r changed when the
  // insert is refused for certain, open refusals offered
  virtual function bit insert_refused(vfw_frame f, vfw_tb_desc_t d, inout vfw_tb_decision_t r);
    // Full for certain only with the connections that surely exist
    if (conns.num() - open_held >= conn_limit) begin
      r.action = ACT_DROP;
      r.reason = DROP_TABLE_FULL;
      return 1;
    end

    // Which insert finds both buckets full depends on the keyed hashes, which
    // the specification leaves free (section 7.2), so once two buckets can be
    // full any insert may be refused. Two IPv6 pairs fill a bucket, which was
    // seen at 59% occupancy with the random tuples of the ACL tests.
    if (conns.num() >= full_threshold || d.ipv6) begin
      vfw_tb_decision_t full = r;
      full.action = ACT_DROP;
      full.reason = (overflow == OVERFLOW_RANDOM) ? DROP_ADMISSION : DROP_TABLE_FULL;
      full.mirror = 0;
      offer(full);
    end
    return 0;
  endfunction

  // A frame reached a connection (accepted: its update is scheduled)
  virtual function void touched(string key, vfw_conn c, vfw_frame f, bit accepted);
  endfunction

  // Before a frame's key is looked up, for outcomes the sweeper leaves open
  virtual function void before_lookup(vfw_frame f, vfw_tb_desc_t d);
  endfunction

  // ==========================================================================
  // Commit walk
  // ==========================================================================

  // A revalidating commit dooms each connection whose originator direction
  // the new generation denies
  // The walk looks each connection up with its key and the fragment flags
  // clear. One that stays allowed takes the new rule, action and mirror bit.
  function void revalidate_all(bit gen);
    foreach (conns[key]) begin
      vfw_conn          c = conns[key];
      vfw_tb_desc_t     d = direction_desc(c, c.originator_upper);
      vfw_tb_decision_t r;
      if (c.stateless) begin
        revalidate_stateless(c, gen);
        continue;
      end
      r = acl_in(d, zone_cfg[d.zone], gen);
      c.reval = r;
      if (r.action == ACT_DROP) c.doomed = 1;
      else c.reval_pending = 1;
    end
  endfunction

  // The key's descriptor as the frames of one direction carry it. An ICMP
  // direction takes its kept {type, code}, and the identifier of an echo
  // key or zero.
  function vfw_tb_desc_t direction_desc(vfw_conn c, bit upper);
    vfw_tb_desc_t d = c.orig_desc;
    bit           reply;
    if (upper != c.originator_upper) begin
      d.src_addr = c.orig_desc.dst_addr;
      d.dst_addr = c.orig_desc.src_addr;
      d.src_port = c.orig_desc.dst_port;
      d.dst_port = c.orig_desc.src_port;
    end
    if (d.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
      d.src_port = c.kept_type_code[upper];
      d.dst_port = vfw_tb_echo(c.orig_desc, reply) ? c.orig_desc.dst_port : 16'h0;
    end
    d.frag = FRAG_NONE;
    return d;
  endfunction

  // Each direction that holds a decision takes the new generation's, and an
  // entry whose originator direction is now denied is doomed (section 8.2)
  function void revalidate_stateless(vfw_conn c, bit gen);
    for (int u = 0; u < 2; u++) begin
      vfw_tb_desc_t d;
      c.reval_dir_valid[u] = c.has_decision[u];
      if (!c.has_decision[u]) continue;
      d = direction_desc(c, u);
      c.reval_dir[u] = acl_in(d, zone_cfg[d.zone], gen);
    end
    c.reval = acl_in(direction_desc(c, c.originator_upper), zone_cfg[c.orig_desc.zone], gen);
    if (c.reval.action == ACT_DROP) c.doomed = 1;
    else c.reval_pending = 1;
  endfunction

  // A stateless direction decided in the old generation after the
  // revalidating walk's lookups were fixed. The walk does not keep such a
  // decision, so from the walk on the direction is looked up in the new
  // generation (section 8.2).
  function bit late_decision(vfw_conn c, bit upper);
    return c.reval_pending && c.has_decision[upper] && !c.reval_dir_valid[upper] &&
           c.decision[upper].generation != c.reval.generation;
  endfunction

  // A frame of a doomed stateless entry before its delete record: the
  // stored decision, revalidated, or a miss in the new generation
  function void stateless_doomed(vfw_frame f, vfw_tb_desc_t d, vfw_zone_cfg_t z, vfw_conn c);
    vfw_tb_decision_t gone = '{action: ACT_DROP, mirror: 0, reason: DROP_REVALIDATED,
                               source: SRC_CONN, zone: d.zone, rule_valid: 0, rule: 0,
                               generation: c.reval.generation};
    vfw_tb_decision_t miss = acl_in(d, z, c.reval.generation);
    offer(gone);
    offer(miss);
    if (stats != null && miss.action == ACT_DROP) stats.denied(f, d, miss, 1);
  endfunction

  // Key of an event record in the form of key_of
  function string record_key(bit [63:0] word[6]);
    bit [143:0] lower = {word[1], word[2], word[5][63:48]};
    bit [143:0] upper = {word[3], word[4], word[5][47:32]};
    return $sformatf("%0h/%0h/%0h/%0h", word[0][11:8], word[0][19:12], lower, upper);
  endfunction

  // A delete record from the event port. A revalidate delete (reason 3)
  // shows that the walk has removed a doomed connection.
  virtual function void delete_record(bit [63:0] word[6]);
    string key = record_key(word);
    if (word[0][7:4] == 4'd3 && conns.exists(key) && conns[key].doomed) begin
      conns[key].deleted_seen = 1;
      doomed_until[key]       = conns[key].last_end + delete_window;
    end
  endfunction

  // Revalidated drop of a frame that may still meet its key's doomed copy
  function bit offer_still_doomed(vfw_frame f, string key, vfw_tb_desc_t d);
    vfw_tb_decision_t gone = '{action: ACT_DROP, mirror: 0, reason: DROP_REVALIDATED,
                               source: SRC_CONN, zone: d.zone, rule_valid: 0, rule: 0,
                               generation: generation};
    if (!doomed_until.exists(key) || f.first_cycle > doomed_until[key]) return 0;
    offer(gone);
    return 1;
  endfunction

  function void forget(string key);
    if (open_create.exists(key) && conns.exists(key)) open_held--;
    conns.delete(key);
  endfunction

  // The flush walk has ended and the table is ready again: no connection
  // is left
  virtual function void flush_done();
    string gone[$];
    foreach (conns[key]) gone.push_back(key);
    foreach (gone[i]) forget(gone[i]);
    commits.delete();
    doomed_until.delete();
    flushing = 0;
  endfunction

  // A decision with the generation in force and nothing else changed
  function vfw_tb_decision_t retagged(vfw_tb_decision_t r);
    r.generation = generation;
    return r;
  endfunction

  // A stateless direction's stored decision as a keep walk leaves it: the
  // generation in force, and a rule that left the set retired, which has no
  // rule and so reports source 5 (sections 7.12 and 8.2)
  function vfw_tb_decision_t walked_decision(vfw_tb_decision_t r);
    bit member = 0;
    r.generation = generation;
    if (r.rule_valid) begin
      foreach (rule_slot[generation][i]) if (rule_slot[generation][i] == r.rule) member = 1;
      if (!member) begin
        r.rule       = 1023;
        r.rule_valid = 0;
        r.source     = SRC_DEFAULT;
      end
    end
    return r;
  endfunction

  // The walk has ended: doomed connections are gone
  // The walk has also retagged every connection with the generation in
  // force. In keep mode one whose rule left the set is retired: rule slot
  // 1,023 with the rule-valid bit clear, its action kept.
  virtual function void walk_done();
    string gone[$];
    foreach (conns[key]) if (conns[key].doomed) gone.push_back(key);
    foreach (gone[i]) forget(gone[i]);
    doomed_until.delete();
    if (!walk_built) return;
    foreach (conns[key]) begin
      vfw_conn c = conns[key];
      if (c.stateless) begin
        for (int u = 0; u < 2; u++) begin
          c.judged_open[u] = 0;
          if (!c.has_decision[u]) continue;
          // A copy that frames held keeps a direction decided since the
          // walk's read, with the new generation, and a read judges its
          // rule (section 8.2). The ports do not show which the walk met.
          if (!revalidate && c.late[u]) begin
            vfw_tb_decision_t read = walked_decision(c.decision[u]);
            c.decision[u]    = retagged(c.decision[u]);
            c.judged[u]      = read;
            c.judged_open[u] = read.rule_valid != c.decision[u].rule_valid ||
                               read.rule != c.decision[u].rule;
          end
          else if (!revalidate) c.decision[u] = walked_decision(c.decision[u]);
          // A direction that the new generation denies keeps no decision,
          // since only allowed decisions are stored (section 7.8)
          else if (c.reval_pending && c.reval_dir_valid[u]) begin
            if (c.reval_dir[u].action == ACT_DROP) c.has_decision[u] = 0;
            else c.decision[u] = c.reval_dir[u];
          end
          // The next frame's lookup then gives what the walk's would
          else if (late_decision(c, u)) c.has_decision[u] = 0;
        end
        if (c.reval_pending) begin
          c.rule       = c.reval.rule;
          c.rule_valid = c.reval.rule_valid;
          c.generation = c.reval.generation;
          c.action     = c.reval.action;
          c.mirror     = c.reval.mirror;
        end
        c.reval_pending   = 0;
        c.reval_dir_valid = '{0, 0};
        c.late            = '{0, 0};
        c.epoch = commits_made;
        continue;
      end
      // A restart that waits for its last beat takes the order, and so does
      // the connection as the frames before that beat see it
      if (c.provisional && c.before_reopen != null)
        walk_order(c.before_reopen, c.reval_pending, c.reval);
      walk_order(c, c.reval_pending, c.reval);
      c.reval_pending = 0;
    end
  endfunction

  // Keep or revalidate order of the walk to one connection
  function void walk_order(vfw_conn c, bit revalidated, vfw_tb_decision_t reval);
    bit member = 0;
    if (revalidated) begin
      c.rule       = reval.rule;
      c.rule_valid = reval.rule_valid;
      c.action     = reval.action;
      c.mirror     = reval.mirror;
    end else if (c.rule_valid) begin
      foreach (rule_slot[generation][i]) if (rule_slot[generation][i] == c.rule) member = 1;
      if (!member) begin
        c.rule       = 1023;
        c.rule_valid = 0;
      end
    end
    c.generation = generation;
    c.epoch      = commits_made;
  endfunction

  // ==========================================================================
  // Commits at the last beat
  // ==========================================================================

  // Updates are applied at each frame's last beat, in last-beat order, and
  // only without the error flag. A check sees the updates of the frames whose
  // last beat came before the frame's first beat.
  function void schedule(vfw_frame f, string key, bit upper, vfw_tb_desc_t d, bit creates,
                         bit originator);
    vfw_tb_commit_t cm;
    int             k = commits.size();
    cm.at         = f.first_cycle + f.beats() - 1;
    cm.port       = f.port;
    cm.key        = key;
    cm.upper      = upper;
    cm.desc       = d;
    cm.error      = f.error;
    cm.creates    = creates;
    cm.originator = originator;
    while (k > 0 && commits[k-1].at > cm.at) k--;
    commits.insert(k, cm);
  endfunction

  function void settle(longint now);
    while (commits.size() > 0 && commits[0].at < now) begin
      vfw_tb_commit_t cm = commits.pop_front();
      vfw_conn        c;
      if (!conns.exists(cm.key)) continue;
      c = conns[cm.key];
      if (cm.originator && c.provisional) begin
        c.originators_in_flight--;
        if (!cm.error) begin
          c.provisional   = 0;
          c.before_reopen = null;
          if (stats != null) stats.created(cm.key, c, cm.port, cm.at);
        end
        else if (c.originators_in_flight == 0 && c.before_reopen != null) begin
          c.before_reopen.last_end = c.last_end;
          conns[cm.key] = c.before_reopen;
          if (reopen_creates > 0) reopen_creates--;
          continue;
        end
        else if (c.originators_in_flight == 0) begin
          forget(cm.key);
          deleted_at[cm.key] = cm.at;
          continue;
        end
      end
      if (cm.error || cm.creates) continue;
      if (cm.desc.protocol == ProtoTcp) void'(tcp_step(c, cm.desc, cm.upper));
      else if (cm.upper != c.originator_upper) c.state = PSEUDO_ESTABLISHED;
    end
  endfunction

  // Hit: the connection's decision after the TCP check, which runs on a copy
  // so that the state itself changes only at the frame's last beat
  function vfw_tb_decision_t conn_hit(vfw_frame f, string key, vfw_conn c, vfw_tb_desc_t d,
                                      bit upper);
    vfw_tb_decision_t r;
    bit               ok = 1;
    bit               originator = (upper == c.originator_upper);
    r = '{action: c.action, mirror: c.mirror, reason: DROP_NONE, source: SRC_CONN, zone: d.zone,
          rule_valid: c.rule_valid, rule: c.rule, generation: c.generation};
    // The commit walk retags the connection at a time the ports do not show
    if (c.epoch != commits_made) retag_open = 1;

    // A restart is applied at its reopening SYN's last beat, rule and
    // generation included, so a frame checked before then is decided by the
    // connection as it was. A last beat within the check window may be seen.
    if (c.provisional && c.before_reopen != null) begin
      vfw_tb_decision_t restarted = r;
      r.action     = c.before_reopen.action;
      r.mirror     = c.before_reopen.mirror;
      r.rule_valid = c.before_reopen.rule_valid;
      r.rule       = c.before_reopen.rule;
      r.generation = c.before_reopen.generation;
      if (c.before_reopen.epoch != commits_made) retag_open = 1;
      if (c.restart_at < f.first_cycle + check_window) offer(restarted);
    end
    if (busy_hits) offer_busy(f, r);

    // A connection that a revalidating commit denies is decided as it stands
    // until the walk reaches it, its frames are dropped as revalidated from
    // the scheduled delete until the delete is done, and later frames are
    // misses in the new generation. The ports show none of these times
    // before the delete record, so all three outcomes stay open until then.
    // After it the miss is taken, and the drop stays open for as long as
    // doomed_until allows. The tests check their order per key.
    if (c.doomed) begin
      vfw_tb_decision_t gone = r;
      vfw_tb_decision_t miss = doomed_miss(d, c);
      if (c.deleted_seen) begin
        bit open = offer_still_doomed(f, key, d);
        if (stats != null && miss.reason == DROP_ACL_DENY) stats.denied(f, d, miss, open);
        return miss;
      end
      gone.action = ACT_DROP;
      gone.reason = DROP_REVALIDATED;
      gone.mirror = 0;
      offer(gone);
      offer(miss);
      if (stats != null && miss.reason == DROP_ACL_DENY) stats.denied(f, d, miss, 1);
      if (d.protocol != ProtoTcp) offer_recreated(key, c, d);
    end

    // Until the walk reaches it, a revalidated connection keeps its decision
    if (c.reval_pending) begin
      vfw_tb_decision_t next = r;
      next.action     = c.reval.action;
      next.mirror     = c.reval.mirror;
      next.rule       = c.reval.rule;
      next.rule_valid = c.reval.rule_valid;
      next.generation = c.reval.generation;
      offer(next);
    end

    // A flushed connection is gone once the walk has passed it, and a TCP
    // segment of it then finds no connection
    if (flushing && d.protocol == ProtoTcp && !plain_syn(d)) begin
      vfw_tb_decision_t gone = r;
      gone.action = ACT_DROP;
      gone.reason = DROP_TCP_NO_CONN;
      gone.mirror = 0;
      offer(gone);
    end

    // A reopening SYN is looked up in the ACL as a miss is. A denied one is
    // dropped and leaves the connection as it was.
    if (d.protocol == ProtoTcp && reopens(c, d, upper)) begin
      r = acl(d, zone_cfg[d.zone]);
      if (stats != null && r.action == ACT_DROP) stats.denied(f, d, r, 1);
      if (r.action == ACT_DROP) return r;
      if (!c.provisional) begin
        c.before_reopen = c.clone();
        c.restart_at    = f.first_cycle + f.beats() - 1;
      end
      c.rule       = r.rule;
      c.rule_valid = r.rule_valid;
      c.generation = r.generation;
      c.action     = r.action;
      c.mirror     = r.mirror;
      c.epoch      = commits_made;
      // A reopened connection is provisional again, as a new one is, and
      // its create event follows the old connection's without a delete
      reopen_creates++;
      c.provisional           = 1;
      c.originators_in_flight = 0;
      c.orig_desc             = d;
    end
    if (d.protocol == ProtoTcp) begin
      vfw_tb_check_t check;
      ok = tcp_step(c.clone(), d, upper);
      open_check(f, key, c, d, upper, ok, r);
      check = '{frame: f, key: key, upper: upper, desc: d, state: c.clone(), ok: ok, decision: r};
      while (recent.size() > 0 && recent[0].frame.first_cycle + check_window < f.first_cycle)
        void'(recent.pop_front());
      recent.push_back(check);
    end
    if (!ok) begin
      r.action = ACT_DROP;
      r.reason = DROP_TCP_INVALID;
      r.mirror = 0;
      touched(key, c, f, 0);
      return r;
    end
    if (originator && c.provisional) c.originators_in_flight++;
    schedule(f, key, upper, d, 0, originator);
    touched(key, c, f, 1);
    if (d.protocol == ProtoTcp && !f.error) reach_back(f, key);
    return r;
  endfunction

  // A frame of either direction of a doomed connection that is not TCP may,
  // once the walk has deleted it, have opened a new connection by the new
  // generation's allow. Later frames of the key, of either direction, may
  // then hit that connection, up to the model's own first miss of the key.
  vfw_tb_decision_t recreate_open[string][$];

  function void offer_recreated(string key, vfw_conn c, vfw_tb_desc_t d);
    recreate_open.delete(key);
    for (int u = 0; u < 2; u++) begin
      vfw_tb_desc_t     side = direction_desc(c, u);
      vfw_tb_decision_t r = acl_in(side, zone_cfg[side.zone], c.reval.generation);
      if (r.action == ACT_DROP) continue;
      r.source = SRC_CONN;
      r.zone   = d.zone;
      offer(r);
      recreate_open[key].push_back(r);
    end
  endfunction

  // The decision of a doomed connection's frame once the walk has deleted
  // it: a TCP segment other than a plain SYN finds no connection, and any
  // other frame is looked up in the generation that doomed it
  function vfw_tb_decision_t doomed_miss(vfw_tb_desc_t d, vfw_conn c);
    if (d.protocol == ProtoTcp && !plain_syn(d))
      return '{action: ACT_DROP, mirror: 0, reason: DROP_TCP_NO_CONN, source: SRC_CONN,
               zone: d.zone, rule_valid: 0, rule: 0, generation: c.reval.generation};
    return acl_in(d, zone_cfg[d.zone], c.reval.generation);
  endfunction

  // A frame of the other port decided before this one, whose check may come
  // after this frame's last beat, may see this update. When seeing it changes
  // that frame's verdict, the other verdict is offered for it.
  function void reach_back(vfw_frame f, string key);
    longint last = f.first_cycle + f.beats() - 1;
    foreach (recent[i]) begin
      vfw_conn later;
      bit      ok_later;
      if (recent[i].key != key || recent[i].frame.port == f.port || recent[i].frame == f) continue;
      if (last >= recent[i].frame.first_cycle + check_window) continue;
      later = recent[i].state.clone();
      foreach (commits[k])
        if (commits[k].key == key && commits[k].at < recent[i].frame.first_cycle + check_window &&
            !commits[k].error && !commits[k].creates && commits[k].desc.protocol == ProtoTcp)
          void'(tcp_step(later, commits[k].desc, commits[k].upper));
      ok_later = tcp_step(later, recent[i].desc, recent[i].upper);
      if (ok_later == recent[i].ok) continue;
      begin
        vfw_tb_decision_t other = recent[i].decision;
        if (!ok_later) begin
          other.action = ACT_DROP;
          other.reason = DROP_TCP_INVALID;
          other.mirror = 0;
        end
        late_frames.push_back(recent[i].frame);
        late_alts.push_back(other);
      end
    end
  endfunction

  // The check runs some cycles after the frame's first beat, so an update
  // whose last beat falls within check_window cycles after that first beat
  // may or may not be seen. The updates are seen in last-beat order, so any
  // leading run of them may be, and a verdict that differs under one of
  // those runs is offered as an open outcome. A pending errored frame that
  // deletes a provisional connection may also have begun its delete.
  int check_window = 24;

  function void open_check(vfw_frame f, string key, vfw_conn c, vfw_tb_desc_t d, bit upper,
                           bit ok, vfw_tb_decision_t r);
    vfw_conn later = c.clone();
    int      in_flight = c.originators_in_flight;
    bit      offered = 0;
    foreach (commits[i]) begin
      bit ok_later;
      if (commits[i].at >= f.first_cycle + check_window) break;
      if (commits[i].key != key) continue;
      if (commits[i].originator && c.provisional) begin
        in_flight--;
        if (commits[i].error && in_flight == 0 && c.before_reopen != null) begin
          offer(restored_decision(c.before_reopen, d, upper, r));
          return;
        end
        if (commits[i].error && in_flight == 0) begin
          offer(deleted_decision(r));
          return;
        end
      end
      if (commits[i].error || commits[i].creates || commits[i].desc.protocol != ProtoTcp)
        continue;
      void'(tcp_step(later, commits[i].desc, commits[i].upper));
      ok_later = tcp_step(later.clone(), d, upper);
      if (ok_later == ok || offered) continue;
      begin
        vfw_tb_decision_t other = r;
        if (!ok_later) begin
          other.action = ACT_DROP;
          other.reason = DROP_TCP_INVALID;
          other.mirror = 0;
        end
        offer(other);
        offered = 1;
      end
    end
  endfunction

  // A frame checked against a connection whose reopen ended in error, as the
  // restored connection decides it
  function vfw_tb_decision_t restored_decision(vfw_conn old, vfw_tb_desc_t d, bit upper,
                                               vfw_tb_decision_t r);
    vfw_tb_decision_t kept = r;
    kept.action     = old.action;
    kept.mirror     = old.mirror;
    kept.rule       = old.rule;
    kept.rule_valid = old.rule_valid;
    kept.generation = old.generation;
    if (!tcp_step(old.clone(), d, upper)) begin
      kept.action = ACT_DROP;
      kept.reason = DROP_TCP_INVALID;
      kept.mirror = 0;
    end
    return kept;
  endfunction

  // A frame that reaches a provisional connection after its delete has begun
  // is dropped as not_ready with source fail mode and no rule
  function vfw_tb_decision_t deleted_decision(vfw_tb_decision_t r);
    vfw_tb_decision_t gone = r;
    gone.action     = ACT_DROP;
    gone.reason     = DROP_NOT_READY;
    gone.source     = SRC_FAIL_MODE;
    gone.mirror     = 0;
    gone.rule_valid = 0;
    gone.rule       = 0;
    return gone;
  endfunction

  // ==========================================================================
  // TCP tracking
  // ==========================================================================

  // The window of a SYN or SYN+ACK is not scaled until the next segment of
  // that direction replaces it
  function int unsigned scaled(vfw_tb_dir_t dir, bit scaling);
    int unsigned window = dir.window;
    return (scaling && !dir.syn_window) ? (window << dir.scale) : window;
  endfunction

  function bit tcp_step(vfw_conn c, vfw_tb_desc_t d, bit upper);
    bit          orig = (upper == c.originator_upper);
    bit          scaling = c.dir[0].scale_seen && c.dir[1].scale_seen;
    vfw_tb_dir_t snd = c.dir[upper];
    vfw_tb_dir_t rcv = c.dir[!upper];
    int unsigned seg_len = d.payload_len + d.tcp_flags[TcpSyn] + d.tcp_flags[TcpFin];
    bit [31:0]   seg_end = d.seq + seg_len;
    int unsigned rwin = scaled(rcv, scaling);
    int unsigned swin = scaled(snd, scaling);
    int unsigned below = (rwin > 65535) ? rwin : 65535;
    int unsigned ack_below = (swin > 65535) ? swin : 65535;
    bit          in_window;
    bit          ack_ok;
    bit          syn = d.tcp_flags[TcpSyn];
    bit          ackf = d.tcp_flags[TcpAck];
    bit          fin = d.tcp_flags[TcpFin];
    bit          rst = d.tcp_flags[TcpRst];

    in_window = (int'(seg_end - snd.edge_seq) <= int'(rwin)) &&
                (int'(snd.edge_seq - seg_end) <= int'(below));
    ack_ok    = ackf && (int'(rcv.edge_seq - d.ack) >= 0) &&
                (int'(rcv.edge_seq - d.ack) <= int'(ack_below));

    // SYN with FIN, or none of SYN, ACK, RST and FIN
    if ((syn && fin) || !(syn || ackf || rst || fin)) return 0;

    // A responder RST in syn_sent must acknowledge the SYN, since the
    // responder has no edge yet; any other RST passes on its sequence alone
    if (rst) begin
      if (c.state == TCP_SYN_SENT && !orig) begin
        if (!ackf || d.ack != rcv.edge_seq) return 0;
      end else if (!in_window) return 0;
      c.state = TCP_CLOSED;
      return 1;
    end
    case (c.state)
      TCP_SYN_SENT: begin
        if (orig && syn && !ackf && seg_end == snd.edge_seq) return 1;
        if (!orig && syn && ackf && d.ack == rcv.edge_seq) begin
          c.dir[upper].isn        = d.seq;
          c.dir[upper].edge_seq   = seg_end;
          c.dir[upper].window     = d.window;
          c.dir[upper].scale      = d.wscale;
          c.dir[upper].scale_seen = d.wscale_valid;
          c.dir[upper].syn_window = 1;
          c.state = TCP_SYN_RECV;
          return 1;
        end
        return 0;
      end
      TCP_SYN_RECV: begin
        if (!orig && syn && ackf && seg_end == snd.edge_seq && d.ack == rcv.edge_seq) return 1;
        if (orig && !syn && !fin && ackf && d.ack == rcv.edge_seq && in_window) begin
          c.state = TCP_ESTABLISHED;
          advance(c, d, upper, seg_end);
          return 1;
        end
        return 0;
      end
      // Segments in fin_wait, closing and time_wait that change no state are
      // taken as in-window segments; the transition table lists only changes.
      // A side that has sent its FIN may send nothing past its edge.
      TCP_ESTABLISHED, TCP_FIN_WAIT, TCP_CLOSING, TCP_TIME_WAIT: begin
        if (c.state == TCP_TIME_WAIT && reopens(c, d, upper)) begin
          restart(c, d, upper, seg_end);
          return 1;
        end
        if (syn || !in_window || !ack_ok) return 0;
        if (fin_sent(c, upper) && int'(seg_end - snd.edge_seq) > 0) return 0;
        if (c.state == TCP_ESTABLISHED && fin) begin
          c.state           = TCP_FIN_WAIT;
          c.fin_upper       = upper;
          c.first_fin_upper = upper;
        end else if (c.state == TCP_FIN_WAIT && fin && upper != c.first_fin_upper) begin
          c.state     = TCP_CLOSING;
          c.fin_upper = upper;
        end else if (c.state == TCP_CLOSING && upper == c.first_fin_upper &&
                     d.ack == c.dir[!c.first_fin_upper].edge_seq) begin
          c.state = TCP_TIME_WAIT;
        end
        advance(c, d, upper, seg_end);
        return 1;
      end
      TCP_CLOSED: begin
        if (!reopens(c, d, upper)) return 0;
        restart(c, d, upper, seg_end);
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  // An originator plain SYN 1 to 2^31 - 1 past its edge reopens a time_wait
  // or closed connection
  function bit reopens(vfw_conn c, vfw_tb_desc_t d, bit upper);
    return (c.state inside {TCP_TIME_WAIT, TCP_CLOSED}) && upper == c.originator_upper &&
           plain_syn(d) && int'(d.seq - c.dir[upper].edge_seq) > 0;
  endfunction

  function void restart(vfw_conn c, vfw_tb_desc_t d, bit upper, bit [31:0] seg_end);
    vfw_tb_dir_t empty = '{default: 0};
    c.state                  = TCP_SYN_SENT;
    c.dir[!upper]            = empty;
    c.dir[upper].isn         = d.seq;
    c.dir[upper].edge_seq    = seg_end;
    c.dir[upper].window      = d.window;
    c.dir[upper].scale       = d.wscale;
    c.dir[upper].scale_seen  = d.wscale_valid;
    c.dir[upper].syn_window  = 1;
  endfunction

  // The first FIN's side has sent its FIN in fin_wait, both sides later
  function bit fin_sent(vfw_conn c, bit upper);
    if (c.state == TCP_FIN_WAIT) return upper == c.first_fin_upper;
    return c.state inside {TCP_CLOSING, TCP_TIME_WAIT};
  endfunction

  function void advance(vfw_conn c, vfw_tb_desc_t d, bit upper, bit [31:0] seg_end);
    // An old retransmission, ending below the edge, keeps the window
    if (int'(seg_end - c.dir[upper].edge_seq) < 0) return;
    c.dir[upper].edge_seq   = seg_end;
    c.dir[upper].window     = d.window;
    c.dir[upper].syn_window = 0;
  endfunction
endclass
