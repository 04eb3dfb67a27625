// ============================================================================
// vfw_tb_icmp.svh : ICMP keys by type, exchange and commit walk
// ============================================================================

typedef struct {
  bit [127:0] addr;
  bit [15:0]  port;
} vfw_tb_endpoint_t;

class vfw_icmp_tests extends vfw_state_tests;
  // Records checked one by one, by type, for the final count
  int checked_records[4];

  static function bit owns_icmp(string name);
    return name inside {"icmp_types", "icmp_identifiers", "icmp_revalidate", "icmp_keys"};
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    env.test_name = name;
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "icmp_types":       icmp_types();
      "icmp_identifiers": icmp_identifiers();
      "icmp_revalidate":  icmp_revalidate();
      "icmp_keys":        icmp_keys();
      default:            $fatal(1, "unknown test %s", name);
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Hosts, frames and rules
  // ==========================================================================

  function bit [127:0] host(bit ipv6, bit a);
    if (ipv6) return a ? a6 : b6;
    return a ? echo_a4 : echo_b4;
  endfunction

  function vfw_tb_endpoint_t ends(bit ipv6, bit a, bit [15:0] port);
    return '{addr: host(ipv6, a), port: port};
  endfunction

  // Message types of each family
  function byte unsigned request_type(bit ipv6);
    return ipv6 ? 8'd128 : 8'd8;
  endfunction

  function byte unsigned reply_type(bit ipv6);
    return ipv6 ? 8'd129 : 8'd0;
  endfunction

  function byte unsigned unreachable_type(bit ipv6);
    return ipv6 ? 8'd1 : 8'd3;
  endfunction

  function byte unsigned redirect_type(bit ipv6);
    return ipv6 ? 8'd137 : 8'd5;
  endfunction

  function bit [15:0] request_port(bit ipv6);
    return {request_type(ipv6), 8'h0};
  endfunction

  // A message between A (port 0) and B (port 1). Bytes 4 and 5 carry the
  // identifier whatever the type, so that a message other than an echo
  // shows whether they are taken as a port. A non-first fragment carries the
  // same bytes as payload, behind no ICMP header.
  function vfw_frame message(bit ipv6, bit from_a, byte unsigned kind, byte unsigned code,
                             bit [15:0] id, bit non_first = 0);
    vfw_packet pkt = new();
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
    pkt.icmp_type = kind;
    pkt.icmp_code = code;
    pkt.icmp_id   = id;
    pkt.src_addr  = host(ipv6, from_a);
    pkt.dst_addr  = host(ipv6, !from_a);
    pkt.frame_len = 98;
    if (non_first && ipv6) pkt.add_ext(44, 8, 185, 1);
    else if (non_first) begin
      pkt.frag_offset = 185;
      pkt.more_frags  = 1;
    end
    return pkt.build(from_a ? 0 : 1);
  endfunction

  // ICMP or ICMPv6 by source port range, optionally from one host and with
  // the destination port (the identifier) in a range
  function vfw_rule icmp_rule(bit ipv6, bit [15:0] sport_lo, bit [15:0] sport_hi,
                              vfw_action_e action = ACT_FORWARD, bit [127:0] source = 0,
                              bit [15:0] dport_lo = 0, bit [15:0] dport_hi = 16'hffff);
    vfw_rule r = proto_rule(ipv6 ? ProtoIcmpV6 : ProtoIcmp, sport_lo, sport_hi);
    r.action   = action;
    r.dport_lo = dport_lo;
    r.dport_hi = dport_hi;
    if (source != 0) begin
      r.src_value = source;
      r.src_mask  = '1;
    end
    return r;
  endfunction

  // Slot of a rule in the generation in force
  function int slot_of(vfw_rule r);
    bit live = loader.live();
    foreach (loader.member[live][s]) if (loader.member[live][s] && loader.slot_rule[s] == r) return s;
    env.fail("rule not in the generation in force");
    return -1;
  endfunction

  // Zone 0 stateful or stateless, no-match drop, every forwarded frame
  // mirrored so that its source, rule and generation show on the host port
  task icmp_start(bit stateless, vfw_rule rules[$], output bit ok);
    vfw_zone_mode_e mode = stateless ? ZONE_STATELESS : ZONE_STATEFUL;
    need_table(mode);
    env.set_zone(0, mode, ACT_DROP, 1, ACT_DROP);
    stats = new(sweep);
    stats.reset_cycle = env.sb.accept_from - 3;
    checked_records = '{0, 0, 0, 0};
    load_rules(rules, ok);
    if (!ok) env.fail("rule set not loaded");
  endtask

  task send_check(vfw_frame f, vfw_action_e action, vfw_reason_e reason, vfw_source_e source,
                  string what);
    send_spaced(f, 200);
    expect_outcome(f, action, reason, source, what);
  endtask

  // The model inserts a stateless entry without a create record, which the
  // engine sends at the insert (interface section 9)
  function void stateless_create(vfw_frame f);
    string key = frame_key(f);
    if (sweep.conns.exists(key) && sweep.conns[key].stateless)
      stats.created(key, sweep.conns[key], f.port, f.first_cycle);
  endfunction

  // ==========================================================================
  // Event records against endpoints written from interface sections 7.1
  // and 9
  // ==========================================================================

  function string endpoint_text(vfw_tb_endpoint_t e);
    return $sformatf("%032h.%04h", e.addr, e.port);
  endfunction

  function void records_at(bit [3:0] kind, vfw_tb_endpoint_t lower, vfw_tb_endpoint_t upper,
                           longint from, longint before_cycle, ref vfw_tb_event found[$]);
    found.delete();
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      if (got.kind != kind || got.seen_at < from || got.seen_at >= before_cycle) continue;
      if (got.lower_addr == lower.addr && got.lower_port == lower.port &&
          got.upper_addr == upper.addr && got.upper_port == upper.port)
        found.push_back(got);
    end
  endfunction

  // Exactly one record of the type with these endpoints, seen from one
  // cycle and before another. A rule below zero is not checked.
  function void expect_record(bit [3:0] kind, vfw_tb_endpoint_t lower, vfw_tb_endpoint_t upper,
                              int port, int rule, string what, longint from = 0,
                              longint before_cycle = longint'(1) << 62);
    string       kinds[4] = '{"?", "create", "delete", "deny"};
    vfw_tb_event found[$];
    records_at(kind, lower, upper, from, before_cycle, found);
    checked_records[kind]++;
    $display("ICMP: %s: %0d %s records, lower %s upper %s", what, found.size(), kinds[kind],
             endpoint_text(lower), endpoint_text(upper));
    if (found.size() != 1) begin
      env.fail($sformatf("%s: %0d %s records with lower %s upper %s, expected one", what,
                         found.size(), kinds[kind], endpoint_text(lower), endpoint_text(upper)));
      return;
    end
    if (found[0].port != port)
      env.fail($sformatf("%s: %s record of port %0d, expected %0d", what, kinds[kind],
                         found[0].port, port));
    if (rule >= 0 && found[0].rule != rule)
      env.fail($sformatf("%s: %s record with rule %0d, expected %0d", what, kinds[kind],
                         found[0].rule, rule));
    if (kind == StatsEventDelete && found[0].detail != StatsDeleteRevalidate)
      env.fail($sformatf("%s: delete record with reason %0d, expected revalidate", what,
                         found[0].detail));
  endfunction

  function void expect_no_record(bit [3:0] kind, vfw_tb_endpoint_t lower,
                                 vfw_tb_endpoint_t upper, string what, longint from = 0);
    vfw_tb_event found[$];
    records_at(kind, lower, upper, from, longint'(1) << 62, found);
    if (found.size() != 0)
      env.fail($sformatf("%s: %0d records of type %0d with lower %s upper %s, expected none",
                         what, found.size(), kind, endpoint_text(lower), endpoint_text(upper)));
  endfunction

  // The records of each type number exactly those checked one by one, then
  // every record against the model
  task check_all_records(string tag);
    int received[4] = '{0, 0, 0, 0};
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      if (got.kind < 4) received[got.kind]++;
    end
    $display("ICMP: %s: %0d create, %0d delete and %0d deny records, %0d, %0d and %0d expected",
             tag, received[1], received[2], received[3], checked_records[1], checked_records[2],
             checked_records[3]);
    for (int k = 1; k < 4; k++)
      if (received[k] != checked_records[k])
        env.fail($sformatf("%s: %0d records of type %0d, expected %0d", tag, received[k], k,
                           checked_records[k]));
    check_records(tag);
  endtask

  // ==========================================================================
  // Messages of other types between the hosts of one connection
  // ==========================================================================

  // Slot 1 forwards destination unreachable and slot 2 echo requests from A,
  // and in a stateless zone slot 3 echo replies from B. Slot 0 forwards UDP.
  // A's unreachable opens its own connection, and both redirects miss it
  // and are denied by no match. A's echo request opens the exchange, B's
  // reply meets it, and B's request with A's identifier misses.
  task icmp_types();
    bit           ok;
    bit           ipv6 = plusarg_int("V6", 0) != 0;
    bit           stateless = plusarg_int("STATELESS", 0) != 0;
    string        family = ipv6 ? "ICMPv6" : "ICMP";
    bit [15:0]    id = 16'h2468;
    byte unsigned unreachable_code = ipv6 ? 8'd3 : 8'd1;
    byte unsigned redirect_code = ipv6 ? 8'd0 : 8'd1;
    bit [15:0]    unreachable_port = {unreachable_type(ipv6), unreachable_code};
    vfw_rule      rules[$];
    vfw_rule      unreachable_rule, request_rule;
    vfw_frame     unreachable, redirect_a, redirect_b, request, reply, request_b;

    unreachable_rule = icmp_rule(ipv6, {unreachable_type(ipv6), 8'h00},
                                 {unreachable_type(ipv6), 8'hff});
    request_rule = icmp_rule(ipv6, request_port(ipv6), request_port(ipv6) | 16'h00ff,
                             ACT_FORWARD, host(ipv6, 1));
    rules.push_back(proto_rule(ProtoUdp));
    rules.push_back(unreachable_rule);
    rules.push_back(request_rule);
    if (stateless)
      rules.push_back(icmp_rule(ipv6, {reply_type(ipv6), 8'h00}, {reply_type(ipv6), 8'hff},
                                ACT_FORWARD, host(ipv6, 0)));
    icmp_start(stateless, rules, ok);
    if (!ok) return;

    unreachable = message(ipv6, 1, unreachable_type(ipv6), unreachable_code, id);
    redirect_a  = message(ipv6, 1, redirect_type(ipv6), redirect_code, id);
    redirect_b  = message(ipv6, 0, redirect_type(ipv6), 8'd0, id);
    request     = message(ipv6, 1, request_type(ipv6), 8'd0, id);
    reply       = message(ipv6, 0, reply_type(ipv6), 8'd0, id);
    request_b   = message(ipv6, 0, request_type(ipv6), 8'd0, id);

    send_check(unreachable, ACT_FORWARD, DROP_NONE, SRC_RULE, {family, " unreachable from A"});
    if (stateless) stateless_create(unreachable);
    send_check(redirect_a, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " redirect from A"});
    send_check(redirect_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " redirect from B"});
    send_check(request, ACT_FORWARD, DROP_NONE, SRC_RULE, {family, " echo request from A"});
    if (stateless) stateless_create(request);
    send_check(reply, ACT_FORWARD, DROP_NONE, stateless ? SRC_RULE : SRC_CONN,
               {family, " echo reply from B"});
    send_check(request_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT,
               {family, " echo request from B with A's identifier"});
    finish_traffic();

    expect_left(unreachable, 1, {family, " unreachable from A"});
    expect_dropped(redirect_a, {family, " redirect from A"});
    expect_dropped(redirect_b, {family, " redirect from B"});
    expect_left(request, 1, {family, " echo request from A"});
    expect_left(reply, 1, {family, " echo reply from B"});
    expect_dropped(request_b, {family, " echo request from B with A's identifier"});

    expect_record(StatsEventCreate, ends(ipv6, 1, unreachable_port), ends(ipv6, 0, 0), 0,
                  slot_of(unreachable_rule), "create of the unreachable");
    expect_record(StatsEventDeny, ends(ipv6, 1, {redirect_type(ipv6), redirect_code}),
                  ends(ipv6, 0, 0), 0, 0, "deny of A's redirect");
    expect_record(StatsEventDeny, ends(ipv6, 0, {redirect_type(ipv6), 8'h0}), ends(ipv6, 1, 0),
                  1, 0, "deny of B's redirect");
    expect_record(StatsEventCreate, ends(ipv6, 1, request_port(ipv6)), ends(ipv6, 0, id), 0,
                  slot_of(request_rule), "create of A's echo exchange");
    expect_record(StatsEventDeny, ends(ipv6, 0, request_port(ipv6)), ends(ipv6, 1, id), 1, 0,
                  "deny of B's echo request");
    check_all_records("icmp types");
    check_occupancy("after the messages");
  endtask

  // ==========================================================================
  // Identifiers equal to the request port, and zero
  // ==========================================================================

  // A's request with the identifier opens the exchange and B's reply meets
  // it. B's request with the same identifier is another exchange, denied by
  // no match, and so is A's reply to it. An identifier of zero follows an
  // unreachable from A, whose key has zero for a port as well.
  task identifier_case(bit ipv6, bit [15:0] id, vfw_rule request_rule, vfw_rule unreachable_rule);
    string    what = $sformatf("%s identifier %04h", ipv6 ? "ICMPv6" : "ICMP", id);
    vfw_frame request = message(ipv6, 1, request_type(ipv6), 8'd0, id);
    vfw_frame reply = message(ipv6, 0, reply_type(ipv6), 8'd0, id);
    vfw_frame request_b = message(ipv6, 0, request_type(ipv6), 8'd0, id);
    vfw_frame reply_a = message(ipv6, 1, reply_type(ipv6), 8'd0, id);
    if (id == 0) begin
      vfw_frame unreachable = message(ipv6, 1, unreachable_type(ipv6), 8'd0, 16'h0);
      send_check(unreachable, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, ": unreachable from A"});
      expect_record(StatsEventCreate, ends(ipv6, 1, {unreachable_type(ipv6), 8'h0}),
                    ends(ipv6, 0, 0), 0, slot_of(unreachable_rule),
                    {what, ": create of the unreachable"});
    end
    send_check(request, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, ": request from A"});
    send_check(reply, ACT_FORWARD, DROP_NONE, SRC_CONN, {what, ": reply from B"});
    send_check(request_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {what, ": request from B"});
    send_check(reply_a, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {what, ": reply from A"});
    env.drain(200);
    expect_left(request, 1, {what, ": request from A"});
    expect_left(reply, 1, {what, ": reply from B"});
    expect_dropped(request_b, {what, ": request from B"});
    expect_dropped(reply_a, {what, ": reply from A"});
    expect_record(StatsEventCreate, ends(ipv6, 1, request_port(ipv6)), ends(ipv6, 0, id), 0,
                  slot_of(request_rule), {what, ": create of A's exchange"});
    expect_record(StatsEventDeny, ends(ipv6, 0, request_port(ipv6)), ends(ipv6, 1, id), 1, 0,
                  {what, ": deny of B's request"}, request_b.first_cycle, reply_a.first_cycle);
    expect_record(StatsEventDeny, ends(ipv6, 0, request_port(ipv6)), ends(ipv6, 1, id), 0, 0,
                  {what, ": deny of A's reply"}, reply_a.first_cycle);
  endtask

  task icmp_identifiers();
    bit      ok;
    vfw_rule rules[$];
    vfw_rule unreachable_rule[2], request_rule[2];
    for (int v = 0; v < 2; v++) begin
      unreachable_rule[v] = icmp_rule(v, {unreachable_type(v), 8'h00},
                                      {unreachable_type(v), 8'hff});
      request_rule[v] = icmp_rule(v, request_port(v), request_port(v) | 16'h00ff, ACT_FORWARD,
                                  host(v, 1));
      rules.push_back(unreachable_rule[v]);
      rules.push_back(request_rule[v]);
    end
    icmp_start(0, rules, ok);
    if (!ok) return;
    identifier_case(0, 16'h0800, request_rule[0], unreachable_rule[0]);
    identifier_case(0, 16'h0000, request_rule[0], unreachable_rule[0]);
    identifier_case(1, 16'h8000, request_rule[1], unreachable_rule[1]);
    identifier_case(1, 16'h0000, request_rule[1], unreachable_rule[1]);
    finish_traffic();
    check_all_records("icmp identifiers");
    check_occupancy("after the exchanges");
  endtask

  // ==========================================================================
  // Keys that no endpoint compare orders
  // ==========================================================================

  // Slot 0 forwards ICMPv6 type 0 code 0 from A, slots 1 and 2 echo
  // requests of code 0 from A
  vfw_rule key_rules[3];

  // ICMPv6 type 0 code 0 from A opens a key with both ports zero. The same
  // message from B has B as its lower endpoint, so it misses and is denied.
  task type_zero_case();
    vfw_frame from_a = message(1, 1, 8'd0, 8'd0, 16'h0077);
    vfw_frame from_b = message(1, 0, 8'd0, 8'd0, 16'h0077);
    vfw_frame again = message(1, 1, 8'd0, 8'd0, 16'h0077);
    send_check(from_a, ACT_FORWARD, DROP_NONE, SRC_RULE, "ICMPv6 type 0 from A");
    send_check(from_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, "ICMPv6 type 0 from B");
    send_check(again, ACT_FORWARD, DROP_NONE, SRC_CONN, "ICMPv6 type 0 from A again");
    env.drain(200);
    expect_left(from_a, 1, "ICMPv6 type 0 from A");
    expect_dropped(from_b, "ICMPv6 type 0 from B");
    expect_left(again, 1, "ICMPv6 type 0 from A again");
    expect_record(StatsEventCreate, ends(1, 1, 16'h0), ends(1, 0, 16'h0), 0, slot_of(key_rules[0]),
                  "create of A's type 0");
    expect_record(StatsEventDeny, ends(1, 0, 16'h0), ends(1, 1, 16'h0), 1, 0,
                  "deny of B's type 0");
  endtask

  // A's request of code 0 opens the exchange. A request of code 1 with the
  // same identifier is another key, which the code 0 rule does not allow,
  // and so is B's reply of code 1.
  task echo_code_case(bit ipv6);
    string            family = ipv6 ? "ICMPv6" : "ICMP";
    bit [15:0]        id = 16'h3c3c;
    vfw_frame         request = message(ipv6, 1, request_type(ipv6), 8'd0, id);
    vfw_frame         reply = message(ipv6, 0, reply_type(ipv6), 8'd0, id);
    vfw_frame         request_1 = message(ipv6, 1, request_type(ipv6), 8'd1, id);
    vfw_frame         reply_1 = message(ipv6, 0, reply_type(ipv6), 8'd1, id);
    vfw_tb_endpoint_t requester_1 = ends(ipv6, 1, request_port(ipv6) | 16'h1);
    send_check(request, ACT_FORWARD, DROP_NONE, SRC_RULE, {family, " request of code 0"});
    send_check(reply, ACT_FORWARD, DROP_NONE, SRC_CONN, {family, " reply of code 0"});
    send_check(request_1, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " request of code 1"});
    send_check(reply_1, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " reply of code 1"});
    env.drain(200);
    expect_left(request, 1, {family, " request of code 0"});
    expect_left(reply, 1, {family, " reply of code 0"});
    expect_dropped(request_1, {family, " request of code 1"});
    expect_dropped(reply_1, {family, " reply of code 1"});
    expect_record(StatsEventCreate, ends(ipv6, 1, request_port(ipv6)), ends(ipv6, 0, id), 0,
                  slot_of(key_rules[ipv6 ? 2 : 1]), {family, " create of the code 0 exchange"});
    expect_record(StatsEventDeny, requester_1, ends(ipv6, 0, id), 0, 0,
                  {family, " deny of the request of code 1"}, request_1.first_cycle,
                  reply_1.first_cycle);
    expect_record(StatsEventDeny, requester_1, ends(ipv6, 0, id), 1, 0,
                  {family, " deny of the reply of code 1"}, reply_1.first_cycle);
  endtask

  // Non-first fragments of an echo request from each host. B's is denied
  // with B as the lower endpoint and zero ports. A's ICMPv6 fragment has
  // zero ports, so the type 0 rule forwards it, and A's ICMP one is denied.
  task fragment_case(bit ipv6);
    string    family = ipv6 ? "ICMPv6" : "ICMP";
    vfw_frame from_a = message(ipv6, 1, request_type(ipv6), 8'd0, 16'h5a5a, 1);
    vfw_frame from_b = message(ipv6, 0, request_type(ipv6), 8'd0, 16'h5a5a, 1);
    if (ipv6) send_check(from_a, ACT_FORWARD, DROP_NONE, SRC_RULE, {family, " fragment from A"});
    else send_check(from_a, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " fragment from A"});
    send_check(from_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {family, " fragment from B"});
    env.drain(200);
    if (ipv6) expect_left(from_a, 1, {family, " fragment from A"});
    else begin
      expect_dropped(from_a, {family, " fragment from A"});
      expect_record(StatsEventDeny, ends(ipv6, 1, 16'h0), ends(ipv6, 0, 16'h0), 0, 0,
                    {family, " deny of A's fragment"}, from_a.first_cycle, from_b.first_cycle);
    end
    expect_dropped(from_b, {family, " fragment from B"});
    expect_record(StatsEventDeny, ends(ipv6, 0, 16'h0), ends(ipv6, 1, 16'h0), 1, 0,
                  {family, " deny of B's fragment"}, from_b.first_cycle);
  endtask

  task icmp_keys();
    bit      ok;
    vfw_rule rules[$];
    key_rules[0] = icmp_rule(1, 16'h0000, 16'h0000, ACT_FORWARD, host(1, 1));
    key_rules[1] = icmp_rule(0, request_port(0), request_port(0), ACT_FORWARD, host(0, 1));
    key_rules[2] = icmp_rule(1, request_port(1), request_port(1), ACT_FORWARD, host(1, 1));
    foreach (key_rules[k]) rules.push_back(key_rules[k]);
    icmp_start(0, rules, ok);
    if (!ok) return;
    type_zero_case();
    for (int v = 0; v < 2; v++) echo_code_case(v);
    for (int v = 0; v < 2; v++) fragment_case(v);
    finish_traffic();
    check_all_records("icmp keys");
    check_occupancy("after the messages");
  endtask

  // ==========================================================================
  // Revalidating commits over ICMP connections (interface sections 7.1
  // and 8.2)
  // ==========================================================================

  // Connections of each family, opened under a set that forwards requests,
  // replies and unreachables:
  //   A's request 0x1111, answered    kept by the first commit, doomed by the second
  //   A's request 0x3333              doomed by the first (identifier out of range)
  //   B's reply 0x2222, no request    doomed by the first (reply denied)
  //   B's reply 0x5555, no request    kept by both (replies from B allowed)
  //   A's unreachable                 kept by both
  localparam bit [15:0] KeptRequest   = 16'h1111;
  localparam bit [15:0] DoomedRequest = 16'h3333;
  localparam bit [15:0] DoomedReply   = 16'h2222;
  localparam bit [15:0] KeptReply     = 16'h5555;

  // One connection with its first frame, the rule that opened it and the
  // outcome of both walks
  typedef struct {
    string            what;
    vfw_frame         first;
    int               rule;
    vfw_tb_endpoint_t lower;
    vfw_tb_endpoint_t upper;
    bit               kept[2];
  } icmp_conn_t;

  icmp_conn_t reval_conns[$];

  // The first frame of a connection, forwarded by its rule
  task reval_open(string what, vfw_frame first, vfw_rule rule, vfw_tb_endpoint_t lower,
                  vfw_tb_endpoint_t upper, bit kept_first, bit kept_second);
    icmp_conn_t c = '{what: what, first: first, rule: slot_of(rule), lower: lower, upper: upper,
                      kept: '{kept_first, kept_second}};
    send_check(first, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, " opened"});
    reval_conns.push_back(c);
  endtask

  task open_reval_conns(bit ipv6, vfw_rule request_rule, vfw_rule reply_rule,
                        vfw_rule unreachable_rule);
    string            family = ipv6 ? "ICMPv6" : "ICMP";
    vfw_tb_endpoint_t requester = ends(ipv6, 1, request_port(ipv6));
    reval_open({family, " request 1111"}, message(ipv6, 1, request_type(ipv6), 8'd0, KeptRequest),
               request_rule, requester, ends(ipv6, 0, KeptRequest), 1, 0);
    send_check(message(ipv6, 0, reply_type(ipv6), 8'd0, KeptRequest), ACT_FORWARD, DROP_NONE,
               SRC_CONN, {family, " reply 1111 from B"});
    reval_open({family, " request 3333"},
               message(ipv6, 1, request_type(ipv6), 8'd0, DoomedRequest), request_rule,
               requester, ends(ipv6, 0, DoomedRequest), 0, 0);
    reval_open({family, " reply 2222"}, message(ipv6, 0, reply_type(ipv6), 8'd0, DoomedReply),
               reply_rule, requester, ends(ipv6, 0, DoomedReply), 0, 0);
    reval_open({family, " reply 5555"}, message(ipv6, 0, reply_type(ipv6), 8'd0, KeptReply),
               reply_rule, requester, ends(ipv6, 0, KeptReply), 1, 1);
    reval_open({family, " unreachable"}, message(ipv6, 1, unreachable_type(ipv6), 8'd1, 16'h7777),
               unreachable_rule, ends(ipv6, 1, {unreachable_type(ipv6), 8'd1}), ends(ipv6, 0, 0),
               1, 1);
  endtask

  // The commit of a fresh set in revalidate mode. The doomed connections'
  // delete records are expected, and the model's choice is compared with
  // the one the rules give.
  task reval_commit(int round, vfw_rule rules[$]);
    bit      ok;
    vfw_conn held[$];
    string   keys[$];
    longint  from = env.cif.cycle;
    foreach (reval_conns[i]) begin
      string key = frame_key(reval_conns[i].first);
      if (!sweep.conns.exists(key)) continue;
      held.push_back(sweep.conns[key]);
      keys.push_back(key);
    end
    load_rules(rules, ok);
    if (!ok) begin
      env.fail($sformatf("commit %0d: rule set not loaded", round + 1));
      return;
    end
    env.drain(400);
    foreach (held[i]) if (!sweep.conns.exists(keys[i]))
      stats.deleted(held[i], StatsDeleteRevalidate, from);
    foreach (reval_conns[i]) begin
      icmp_conn_t c = reval_conns[i];
      bit         held_then = (round == 0) || c.kept[0];
      bit         held_now = sweep.conns.exists(frame_key(c.first));
      string      what = $sformatf("commit %0d, %s", round + 1, c.what);
      if (!held_then) continue;
      if (held_now != c.kept[round])
        env.fail($sformatf("%s: the model %s the connection, the rules %s it", what,
                           held_now ? "keeps" : "deletes", c.kept[round] ? "keep" : "deny"));
      if (c.kept[round]) expect_no_record(StatsEventDelete, c.lower, c.upper, what, from);
      else expect_record(StatsEventDelete, c.lower, c.upper, 0, -1, what, from);
    end
    check_occupancy($sformatf("after commit %0d", round + 1));
  endtask

  task icmp_revalidate();
    bit      ok;
    vfw_rule rules[$];
    vfw_rule opening[2][3], first[2][4], second[2][3];

    for (int v = 0; v < 2; v++) begin
      bit [15:0] request = request_port(v);
      bit [15:0] reply = {reply_type(v), 8'h0};
      bit [15:0] unreachable = {unreachable_type(v), 8'h0};
      opening[v][0] = icmp_rule(v, request, request | 16'h00ff);
      opening[v][1] = icmp_rule(v, reply, reply | 16'h00ff);
      opening[v][2] = icmp_rule(v, unreachable, unreachable | 16'h00ff);
      foreach (opening[v][k]) rules.push_back(opening[v][k]);
      // First commit: replies 0x2000 to 0x2FFF denied, requests 0x1000 to
      // 0x1FFF forwarded, the unreachable of code 1 forwarded only with a
      // destination port of zero, replies from B forwarded
      first[v][0] = icmp_rule(v, reply, reply | 16'h00ff, ACT_DROP, 0, 16'h2000, 16'h2fff);
      first[v][1] = icmp_rule(v, request, request | 16'h00ff, ACT_FORWARD, 0, 16'h1000, 16'h1fff);
      first[v][2] = icmp_rule(v, unreachable | 16'h1, unreachable | 16'h1, ACT_FORWARD, 0, 0, 0);
      first[v][3] = icmp_rule(v, reply, reply | 16'h00ff, ACT_FORWARD, host(v, 0));
      // Second commit: requests denied, replies and unreachables forwarded
      second[v][0] = icmp_rule(v, request, request | 16'h00ff, ACT_DROP);
      second[v][1] = icmp_rule(v, reply, reply | 16'h00ff);
      second[v][2] = icmp_rule(v, unreachable, unreachable | 16'h00ff);
    end
    icmp_start(0, rules, ok);
    if (!ok) return;
    set_policy(OVERFLOW_REFUSE, 1);
    reval_conns.delete();
    for (int v = 0; v < 2; v++) open_reval_conns(v, opening[v][0], opening[v][1], opening[v][2]);
    env.drain(200);
    resolve_all();
    foreach (reval_conns[i])
      expect_record(StatsEventCreate, reval_conns[i].lower, reval_conns[i].upper,
                    reval_conns[i].first.port, reval_conns[i].rule,
                    {"create of ", reval_conns[i].what});
    check_occupancy("before the commits");

    rules.delete();
    for (int v = 0; v < 2; v++) foreach (first[v][k]) rules.push_back(first[v][k]);
    reval_commit(0, rules);
    for (int v = 0; v < 2; v++) begin
      string family = v ? "ICMPv6" : "ICMP";
      vfw_frame f;
      send_check(message(v, 0, reply_type(v), 8'd0, KeptRequest), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " reply 1111 after the first commit"});
      f = message(v, 0, reply_type(v), 8'd0, DoomedReply);
      send_check(f, ACT_DROP, DROP_ACL_DENY, SRC_RULE, {family, " reply 2222 after the first commit"});
      expect_record(StatsEventDeny, ends(v, 1, request_port(v)), ends(v, 0, DoomedReply), 1,
                    slot_of(first[v][0]), {family, " deny of reply 2222"}, f.first_cycle);
      f = message(v, 1, request_type(v), 8'd0, DoomedRequest);
      send_check(f, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT,
                 {family, " request 3333 after the first commit"});
      expect_record(StatsEventDeny, ends(v, 1, request_port(v)), ends(v, 0, DoomedRequest), 0, 0,
                    {family, " deny of request 3333"}, f.first_cycle);
      send_check(message(v, 1, unreachable_type(v), 8'd1, 16'h7777), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " unreachable after the first commit"});
      send_check(message(v, 1, request_type(v), 8'd0, KeptReply), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " request 5555 after the first commit"});
    end
    env.drain(200);

    rules.delete();
    for (int v = 0; v < 2; v++) foreach (second[v][k]) rules.push_back(second[v][k]);
    reval_commit(1, rules);
    for (int v = 0; v < 2; v++) begin
      string family = v ? "ICMPv6" : "ICMP";
      vfw_frame f = message(v, 1, request_type(v), 8'd0, KeptRequest);
      send_check(f, ACT_DROP, DROP_ACL_DENY, SRC_RULE, {family, " request 1111 after the second commit"});
      expect_record(StatsEventDeny, ends(v, 1, request_port(v)), ends(v, 0, KeptRequest), 0,
                    slot_of(second[v][0]), {family, " deny of request 1111"}, f.first_cycle);
      send_check(message(v, 0, reply_type(v), 8'd0, KeptReply), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " reply 5555 after the second commit"});
      send_check(message(v, 1, request_type(v), 8'd0, KeptReply), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " request 5555 after the second commit"});
      send_check(message(v, 1, unreachable_type(v), 8'd1, 16'h7777), ACT_FORWARD, DROP_NONE,
                 SRC_CONN, {family, " unreachable after the second commit"});
    end
    finish_traffic();
    check_all_records("icmp revalidate");
    check_occupancy("at the end");
  endtask
endclass
