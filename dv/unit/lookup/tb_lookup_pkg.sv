// ============================================================================
// tb_lookup_pkg.sv : lookup path reference model and frame records
// ============================================================================

package tb_lookup_pkg;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import acl_tb_pkg::*;
  import tb_tcp_pkg::*;

  // ==========================================================================
  // Frames
  // ==========================================================================

  class tb_frame;
    int unsigned   id;
    int unsigned   flow;  // flow index, or -1 for none
    vfw_desc_t     desc;
    int unsigned   beats;
    bit            error;
    longint        first_cycle;
    longint        desc_cycle;
    longint        eof_cycle;
    longint        decided_cycle;
    bit            eof_sent;
    bit            decided;
    bit            preset;  // expected outcome set by a directed case
    bit            committed;  // model effect already taken
    vfw_decision_t got;

    // Expected outcome and its open alternative
    vfw_decision_t wanted;
    bit            creates;  // an allowed miss that opens a connection
    bit            busy_allowed;  // a miss may be refused for want of an entry
    bit            flushed;  // in flight at a flush, may be dropped as not ready
    bit            hit;  // checked against an existing connection
    bit            accepted;  // passed its check
    bit            reopens;  // a SYN that reopens a closed connection
    bit            inserts;  // a miss whose allowed outcome writes a new entry
    int unsigned   entries_at_decide;  // table entries when the outcome was taken

    // Frames of the lookup path that were not finished while this one was
    // undecided, the most seen on its own port and on both ports
    int unsigned   peak_port_inflight;
    int unsigned   peak_inflight;
  endclass

  // ==========================================================================
  // Connections
  // ==========================================================================

  class tb_conn;
    bit          upper_orig;
    bit          rule_valid;
    int unsigned rule;
    bit          generation;
    vfw_action_e action;
    bit          mirror;
    bit          ipv6;
    tb_tcp_model tcp;
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Decisions follow the decision list and the lookup path of the
  // specification: rules are scanned in slot order, connections sit in an
  // associative array by normalized key, and TCP segments go through the
  // tracker model of the TCP unit testbench.
  class tb_lookup_model;
    vfw_zone_cfg_t zone_cfg[Zones];
    acl_rule rules[int unsigned];  // generation 0, by slot
    acl_rule next_rules[int unsigned];  // generation 1, by slot
    bit generation;  // in force for new lookups
    tb_conn conns[string];
    bit stateless_entries[string];  // stateless zone entries, IPv6 or not
    bit admission_closed[Zones];  // zone token rate of 0
    int unsigned capacity;  // table ways, buckets times ways

    // Ways in use: one for an IPv4 entry, an aligned pair for IPv6
    function int unsigned ways_used();
      int unsigned ways;
      ways = 0;
      foreach (conns[key]) ways += conns[key].ipv6 ? 2 : 1;
      foreach (stateless_entries[key]) ways += stateless_entries[key] ? 2 : 1;
      return ways;
    endfunction

    // An insert is refused when both of its buckets, one in each bank half,
    // have no free way (no free aligned pair for IPv6). The hashes that pick
    // the buckets are keyed and not specified, so any insert may be refused
    // once that many ways are in use.
    static function int unsigned full_ways(bit ipv6);
      return ipv6 ? 2 * 2 : 2 * Ways;
    endfunction

    // Expected outcome of an insert that no way can take
    function void refuse_full(tb_frame f, ref vfw_decision_t r);
      r.action  = ACT_DROP;
      r.reason  = DROP_TABLE_FULL;
      r.mirror  = 0;
      f.creates = 0;
      f.inserts = 0;
    endfunction

    // Section 7.1. ICMP and ICMPv6 keys do not compare their endpoints. An
    // echo reply's destination, the requester, is lower with {request type,
    // the reply's code} and its source upper with the identifier. Every
    // other ICMP frame, a non-first fragment among them, has its source
    // lower with its own ports. Other protocols order their endpoints by
    // compare.
    static function void key_endpoints(vfw_desc_t d, output bit [143:0] lower,
                                       output bit [143:0] higher, output bit upper);
      bit [143:0] src;
      bit [143:0] dst;
      bit [7:0]   kind;
      bit [7:0]   request_type;
      kind         = d.src_port[15:8];
      request_type = (d.protocol == ProtoIcmpV6) ? 8'd128 : 8'd8;
      src          = {d.src_addr, d.src_port};
      dst          = {d.dst_addr, d.dst_port};
      if (d.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
        upper = d.frag != FRAG_NONFIRST && ((d.protocol == ProtoIcmp && kind == 8'd0)
            || (d.protocol == ProtoIcmpV6 && kind == 8'd129));
        if (upper) begin
          src = {d.src_addr, d.dst_port};
          dst = {d.dst_addr, request_type, d.src_port[7:0]};
        end
      end else begin
        upper = src > dst;
      end
      lower  = upper ? dst : src;
      higher = upper ? src : dst;
    endfunction

    static function string key_of(vfw_desc_t d, output bit upper);
      bit [143:0] lower;
      bit [143:0] higher;
      key_endpoints(d, lower, higher, upper);
      return $sformatf("%0h/%0h/%0h/%0h", d.zone, d.protocol, lower, higher);
    endfunction

    static function vfw_acl_key_t acl_key(vfw_desc_t d);
      vfw_acl_key_t key;
      key                                = '0;
      key.ternary.zone                   = d.zone;
      key.ternary.protocol               = d.protocol;
      key.ternary.src_addr               = d.src_addr;
      key.ternary.dst_addr               = d.dst_addr;
      key.ternary.flags[AclFlagIpv6]     = d.ipv6;
      key.ternary.flags[AclFlagFirst]    = d.frag == FRAG_FIRST;
      key.ternary.flags[AclFlagNonFirst] = d.frag == FRAG_NONFIRST;
      key.src_port                       = d.src_port;
      key.dst_port                       = d.dst_port;
      return key;
    endfunction

    static function vfw_tcp_seg_t segment(vfw_desc_t d, bit upper);
      vfw_tcp_seg_t seg;
      seg.tcp          = d.protocol == ProtoTcp;
      seg.upper        = upper;
      seg.flags        = d.tcp_flags;
      seg.seq          = d.seq;
      seg.ack          = d.ack;
      seg.window       = d.window;
      seg.wscale_valid = d.wscale_valid;
      seg.wscale       = d.wscale;
      seg.payload_len  = d.payload_len;
      return seg;
    endfunction

    // Linear scan in slot order
    function vfw_decision_t acl(vfw_desc_t d);
      vfw_decision_t r;
      vfw_acl_key_t  key;
      int unsigned   slots[$];
      acl_rule       set  [int unsigned];
      set = generation ? next_rules : rules;
      key = acl_key(d);
      r = '0;
      r.handle = d.handle;
      r.zone = d.zone;
      r.generation = generation;
      r.action = zone_cfg[d.zone].no_match_action;
      r.source = SRC_DEFAULT;
      foreach (set[slot]) slots.push_back(slot);
      slots.sort();
      foreach (slots[k]) begin
        if (set[slots[k]].match_key(key)) begin
          r.action     = set[slots[k]].action;
          r.mirror     = set[slots[k]].mirror;
          r.source     = SRC_RULE;
          r.rule_valid = 1'b1;
          r.rule       = RuleBits'(slots[k]);
          break;
        end
      end
      if (r.action == ACT_DROP) r.reason = DROP_ACL_DENY;
      return r;
    endfunction

    static function bit plain_syn(vfw_desc_t d);
      return d.tcp_flags[TcpSyn] && !d.tcp_flags[TcpAck] && !d.tcp_flags[TcpRst]
          && !d.tcp_flags[TcpFin];
    endfunction

    // Expected decision of a frame whose key has nothing in flight
    function void decide(tb_frame f);
      vfw_decision_t r;
      vfw_zone_cfg_t z;
      string         key;
      bit            upper;
      z = zone_cfg[f.desc.zone];
      f.creates = 0;
      f.busy_allowed = 0;
      f.hit = 0;
      f.accepted = 0;
      f.reopens = 0;
      f.inserts = 0;
      f.entries_at_decide = conns.num() + stateless_entries.num();
      r = '0;
      r.handle = f.desc.handle;
      r.zone = f.desc.zone;
      r.generation = generation;
      if (z.mode == ZONE_BYPASS) begin
        r.source = SRC_BYPASS;
      end else if (f.desc.frag == FRAG_NONFIRST) begin
        r = acl(f.desc);
        f.busy_allowed = 1;
      end else if (z.mode == ZONE_STATELESS) begin
        r = acl(f.desc);
        f.busy_allowed = 1;
        key = key_of(f.desc, upper);
        f.inserts = r.action != ACT_DROP && !stateless_entries.exists(key);
      end else begin
        key = key_of(f.desc, upper);
        if (conns.exists(key)) begin
          tb_conn      c;
          tb_tcp_model copy;
          c = conns[key];
          f.hit = 1;
          copy = new c.tcp;
          f.accepted = copy.apply(segment(f.desc, upper));
          r.action = c.action;
          r.mirror = c.mirror;
          r.source = SRC_CONN;
          r.rule_valid = c.rule_valid;
          r.rule = c.rule_valid ? RuleBits'(c.rule) : '0;
          r.generation = c.generation;
          if (f.accepted && copy.reopened) begin
            // Looked up in the ACL as a miss is
            f.reopens = 1;
            r = acl(f.desc);
            f.creates = r.action != ACT_DROP;
          end else if (!f.accepted) begin
            r.action = ACT_DROP;
            r.reason = DROP_TCP_INVALID;
            r.mirror = 0;
          end
        end else if (f.desc.protocol == ProtoTcp && !plain_syn(f.desc)) begin
          r.action = ACT_DROP;
          r.reason = DROP_TCP_NO_CONN;
          r.source = SRC_CONN;
          f.busy_allowed = 1;
        end else begin
          r = acl(f.desc);
          f.busy_allowed = 1;
          f.creates = r.action != ACT_DROP;
          // An allowed new connection of a zone with a token rate of 0 is
          // refused at admission
          if (f.creates && admission_closed[f.desc.zone]) begin
            r.action  = ACT_DROP;
            r.reason  = DROP_ADMISSION;
            r.mirror  = 0;
            f.creates = 0;
          end
          f.inserts = f.creates;
        end
      end
      // A full table refuses every insert. The ways are counted only once
      // the entries could fill them, to keep the run short.
      if (f.inserts && 2 * f.entries_at_decide + 2 > capacity
          && ways_used() + (f.desc.ipv6 ? 2 : 1) > capacity)
        refuse_full(f, r);
      if (r.action == ACT_FORWARD && z.mirror) r.mirror = 1;
      if (r.action != ACT_FORWARD) r.mirror = 0;
      f.wanted = r;
    endfunction

    // Expected decision of a frame of a connection that a revalidating walk
    // deletes, decided from the walk's order to the end of the delete, or
    // waiting for the walk's lock (section 7.7, rule 6)
    function void revalidated(tb_frame f);
      vfw_decision_t r;
      r = '0;
      r.handle = f.desc.handle;
      r.zone = f.desc.zone;
      r.action = ACT_DROP;
      r.reason = DROP_REVALIDATED;
      r.source = SRC_CONN;
      r.generation = generation;
      f.creates = 0;
      f.busy_allowed = 0;
      f.hit = 0;
      f.accepted = 0;
      f.reopens = 0;
      f.inserts = 0;
      f.wanted = r;
    endfunction

    // Effect of a clean reopening SYN whose restart waited for its last beat
    // when the commit walk reached its connection (section 8.2). The restart
    // takes the walk's generation and, from a revalidating walk, the
    // originator direction's new decision. A denied direction deletes the
    // connection, which is not restarted.
    function void walked_restart(tb_frame f, bit walk_generation, bit revalidate,
                                 vfw_decision_t walk);
      string key;
      bit    upper;
      key = key_of(f.desc, upper);
      if (revalidate && walk.action == ACT_DROP) begin
        conns.delete(key);
        return;
      end
      commit(f);
      if (!conns.exists(key)) return;
      conns[key].generation = walk_generation;
      if (revalidate) begin
        conns[key].rule_valid = walk.rule_valid;
        conns[key].rule       = walk.rule;
        conns[key].action     = walk.action;
        conns[key].mirror     = walk.rule_valid && walk.action == ACT_FORWARD && walk.mirror;
      end
    endfunction

    // Effect of a decided frame whose last beat is in
    function void commit(tb_frame f);
      string  key;
      bit     upper;
      tb_conn c;
      key = key_of(f.desc, upper);
      if (f.got.action == ACT_DROP
          && f.got.reason inside {DROP_CLASSIFIER_BUSY, DROP_NOT_READY, DROP_REVALIDATED,
                                  DROP_TABLE_FULL})
        return;
      if (zone_cfg[f.desc.zone].mode == ZONE_STATELESS) begin
        if (f.inserts) stateless_entries[key] = f.desc.ipv6;
        return;
      end
      if (f.reopens && (!f.creates || f.error)) begin
        // A denied reopen, or one whose SYN ends in error, leaves the
        // connection as it was
        return;
      end else if (f.creates && f.error) begin
        // A provisional connection whose only originator frame ended in
        // error is deleted again
        conns.delete(key);
      end else if (f.creates) begin
        c            = new();
        c.upper_orig = upper;
        c.rule_valid = f.wanted.rule_valid;
        c.rule       = f.wanted.rule;
        c.generation = f.wanted.generation;
        c.action     = f.wanted.action;
        c.ipv6       = f.desc.ipv6;
        c.mirror     = f.wanted.rule_valid && f.wanted.action == ACT_FORWARD && acl(f.desc).mirror;
        c.tcp        = new();
        void'(c.tcp.apply(segment(f.desc, upper)));
        conns[key] = c;
      end else if (f.hit && f.accepted && !f.error) begin
        void'(conns[key].tcp.apply(segment(f.desc, upper)));
      end
    endfunction
  endclass

endpackage
