// ============================================================================
// vfw_tb_state.svh : ICMP keys, reopens in error and flushes
// ============================================================================

class vfw_state_tests extends vfw_sweep_tests;
  vfw_stats_model stats;

  // ICMP hosts of the echo cases, A on port 0 and B on port 1
  bit [127:0] echo_a4 = {80'h0, 16'hffff, 32'h0a01_0101};
  bit [127:0] echo_b4 = {80'h0, 16'hffff, 32'h0a02_0202};

  // Flows of the flush cases
  localparam int FlushFlows = 300;

  static function bit owns(string name);
    return name inside {"icmp_echo_reply", "reopen_create_v6", "reopen_error", "flush_walk",
                        "flush_aging"};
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
      "icmp_echo_reply":  icmp_echo_reply();
      "reopen_create_v6": reopen_create_v6();
      "reopen_error":     reopen_error();
      "flush_walk":       flush_walk();
      "flush_aging":      flush_aging();
      default:            $fatal(1, "unknown test %s", name);
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // Stateful zone 0 with no-match drop, the rules loaded, event records
  // expected by the statistics model
  task state_start(vfw_rule rules[$], output bit ok);
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 0, ACT_DROP);
    stats = new(sweep);
    stats.reset_cycle = env.sb.accept_from - 3;
    load_rules(rules, ok);
    if (!ok) env.fail("rule set not loaded");
  endtask

  function vfw_rule proto_rule(byte unsigned protocol, bit [15:0] sport_lo = 0,
                               bit [15:0] sport_hi = 16'hffff, bit mirror = 0);
    vfw_rule r = new();
    r.proto_value = protocol;
    r.proto_mask  = 8'hff;
    r.sport_lo    = sport_lo;
    r.sport_hi    = sport_hi;
    r.mirror      = mirror;
    return r;
  endfunction

  // The model's decision for a frame against the outcome the rules give,
  // with no outcome left open
  function void expect_outcome(vfw_frame f, vfw_action_e action, vfw_reason_e reason,
                               vfw_source_e source, string what);
    vfw_sb_item e = item_of(f);
    if (e == null) begin
      env.fail($sformatf("%s: frame not received", what));
      return;
    end
    foreach (e.alts[i]) if (e.alts[i].reason != DROP_TABLE_FULL) begin
      env.fail($sformatf("%s: outcome %s %s left open", what, e.alts[i].action.name(),
                         e.alts[i].reason.name()));
      break;
    end
    if (e.decision.action != action || e.decision.reason != reason || e.decision.source != source)
      env.fail($sformatf("%s: the model decides %s %s source %s, the rules give %s %s source %s",
                         what, e.decision.action.name(), e.decision.reason.name(),
                         e.decision.source.name(), action.name(), reason.name(), source.name()));
  endfunction

  // After the drain: a forwarded frame left on TX, and with a host copy when
  // mirrored
  function void expect_left(vfw_frame f, bit mirrored, string what);
    vfw_sb_item e = item_of(f);
    if (e == null) return;
    $display("STATE: %s: model %s %s source %s, TX %0d, host %0d", what,
             e.decision.action.name(), e.decision.reason.name(), e.decision.source.name(),
             e.tx_seen, e.host_seen);
    if (!e.tx_seen) env.fail($sformatf("%s: not forwarded", what));
    if (mirrored && !e.host_seen) env.fail($sformatf("%s: no host copy", what));
  endfunction

  function void expect_dropped(vfw_frame f, string what);
    vfw_sb_item e = item_of(f);
    if (e == null) return;
    $display("STATE: %s: model %s %s source %s, TX %0d, host %0d", what,
             e.decision.action.name(), e.decision.reason.name(), e.decision.source.name(),
             e.tx_seen, e.host_seen);
    if (e.tx_seen || e.host_seen) env.fail($sformatf("%s: left although dropped", what));
  endfunction

  // Event records of one kind whose key is the frame's, received from a cycle on
  function int records_of(vfw_frame f, bit [3:0] kind, longint from);
    vfw_tb_event want = new();
    int          count = 0;
    want.set_key(sweep.parse(f));
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      if (got.kind == kind && got.key() == want.key() && got.seen_at >= from) count++;
    end
    return count;
  endfunction

  task check_records(string tag);
    int errors;
    resolve_all();
    errors = stats.check_events(env.sb, tag);
    if (errors != 0) env.fail($sformatf("%s: %0d event records differ from the model", tag, errors));
  endtask

  // ==========================================================================
  // ICMP echo replies (interface sections 3.2, 7.1 and 7.6)
  // ==========================================================================

  function vfw_frame echo(bit ipv6, bit reply, bit [15:0] id);
    vfw_packet pkt = new();
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
    pkt.icmp_type = ipv6 ? (reply ? 8'd129 : 8'd128) : (reply ? 8'd0 : 8'd8);
    pkt.icmp_code = 0;
    pkt.icmp_id   = id;
    pkt.src_addr  = reply ? (ipv6 ? b6 : echo_b4) : (ipv6 ? a6 : echo_a4);
    pkt.dst_addr  = reply ? (ipv6 ? a6 : echo_a4) : (ipv6 ? b6 : echo_b4);
    pkt.frame_len = 98;
    return pkt.build(reply ? 1 : 0);
  endfunction

  // One request and its reply. A reply of the request's identifier hits the
  // request's connection (source 4), one of another identifier misses and
  // its {type, code} of 0 is denied by no match.
  task echo_pair(bit ipv6, bit [15:0] id, bit [15:0] reply_id);
    string    family = ipv6 ? "ICMPv6" : "ICMP";
    vfw_frame request = echo(ipv6, 0, id);
    vfw_frame reply = echo(ipv6, 1, reply_id);
    send_spaced(request, 200);
    send_spaced(reply, 200);
    expect_outcome(request, ACT_FORWARD, DROP_NONE, SRC_RULE,
                   $sformatf("%s echo request id %04h", family, id));
    if (reply_id == id) begin
      expect_outcome(reply, ACT_FORWARD, DROP_NONE, SRC_CONN,
                     $sformatf("%s echo reply id %04h", family, reply_id));
      if (sweep.conns.exists(frame_key(request))) begin
        sweep.settle(env.cif.cycle);
        if (sweep.conns[frame_key(request)].state != PSEUDO_ESTABLISHED)
          env.fail($sformatf("%s echo reply: the model leaves the connection %s", family,
                             sweep.conns[frame_key(request)].state.name()));
      end else env.fail($sformatf("%s echo request: the model holds no connection", family));
    end else begin
      expect_outcome(reply, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT,
                     $sformatf("%s echo reply id %04h to a request id %04h", family, reply_id,
                               id));
    end
  endtask

  task icmp_echo_reply();
    bit       ok;
    vfw_rule  rules[$];
    rules.push_back(proto_rule(ProtoIcmp, 16'h0800, 16'h08ff, 1));
    rules.push_back(proto_rule(ProtoIcmpV6, 16'h8000, 16'h80ff, 1));
    state_start(rules, ok);
    if (!ok) return;

    echo_pair(0, 16'h1234, 16'h1234);
    echo_pair(1, 16'h5678, 16'h5678);
    echo_pair(0, 16'h2222, 16'h3333);
    echo_pair(1, 16'h4444, 16'h5555);
    finish_traffic();

    // Requests on port 0 and replies on port 1, in the order sent
    for (int k = 0; k < 4; k++) begin
      string what = $sformatf("%s pair %0d", k % 2 ? "ICMPv6" : "ICMP", k);
      expect_left(env.sb.items[0][k].frame, 1, {what, " request"});
      if (k < 2) expect_left(env.sb.items[1][k].frame, 1, {what, " reply"});
      else expect_dropped(env.sb.items[1][k].frame, {what, " reply of another identifier"});
    end
    check_records("icmp");
    check_occupancy("after the echo pairs");
  endtask

  // ==========================================================================
  // TCP segments of the reopen cases, A on port 0 to B port 80 on port 1
  // ==========================================================================

  bit        seg_v6;
  bit [15:0] seg_port = 16'd30000;

  function vfw_frame segment(bit from_a, byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                             int payload = 0);
    vfw_packet pkt = new();
    pkt.l3        = seg_v6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = from_a ? (seg_v6 ? a6 : a4) : (seg_v6 ? b6 : b4);
    pkt.dst_addr  = from_a ? (seg_v6 ? b6 : b4) : (seg_v6 ? a6 : a4);
    pkt.src_port  = from_a ? seg_port : 16'd80;
    pkt.dst_port  = from_a ? 16'd80 : seg_port;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.window    = 16'h8000;
    pkt.payload   = payload;
    pkt.frame_len = 60;
    return pkt.build(from_a ? 0 : 1);
  endfunction

  task send_expect(vfw_frame f, vfw_action_e action, vfw_reason_e reason, string what,
                   int gap = 100);
    send_spaced(f, gap);
    expect_outcome(f, action, reason, SRC_CONN, what);
  endtask

  // Open and close to time_wait, or open and close by a RST of B. The edges
  // left are returned.
  task open_close(bit by_rst, bit [31:0] a_isn, bit [31:0] b_isn, output bit [31:0] a_edge,
                  output bit [31:0] b_edge);
    send_spaced(segment(1, 8'h02, a_isn, 0), 100);
    expect_outcome(env.sb.items[0][$].frame, ACT_FORWARD, DROP_NONE, SRC_RULE, "SYN");
    send_expect(segment(0, 8'h12, b_isn, a_isn + 1), ACT_FORWARD, DROP_NONE, "SYN+ACK");
    send_expect(segment(1, 8'h10, a_isn + 1, b_isn + 1), ACT_FORWARD, DROP_NONE, "ACK");
    if (by_rst) begin
      send_expect(segment(0, 8'h04, b_isn + 1, 0), ACT_FORWARD, DROP_NONE, "B RST");
      a_edge = a_isn + 1;
      b_edge = b_isn + 1;
      return;
    end
    send_expect(segment(1, 8'h11, a_isn + 1, b_isn + 1), ACT_FORWARD, DROP_NONE, "A FIN");
    send_expect(segment(0, 8'h11, b_isn + 1, a_isn + 2), ACT_FORWARD, DROP_NONE, "B FIN");
    send_expect(segment(1, 8'h10, a_isn + 2, b_isn + 2), ACT_FORWARD, DROP_NONE,
                "A ACK of B's FIN");
    a_edge = a_isn + 2;
    b_edge = b_isn + 2;
  endtask

  function vfw_tb_conn_state_e model_state(vfw_frame f);
    string key = frame_key(f);
    sweep.settle(env.cif.cycle);
    if (!sweep.conns.exists(key)) return PSEUDO_NEW;
    return sweep.conns[key].state;
  endfunction

  // ==========================================================================
  // Create record of a reopened IPv6 connection (interface section 9)
  // ==========================================================================

  // The expected record of a create from the model's connection, and the
  // received one, compared beat by beat. The timestamp is checked by the
  // statistics model against its window.
  function void compare_create(vfw_frame seen, vfw_tb_event want, string what);
    vfw_tb_event got = vfw_tb_event::decode(seen);
    bit [63:0]   expected_word[6];
    bit [63:0]   got_word[6];
    expected_word[0] = {16'h0, 15'h0, 1'(want.generation), want.rule, 1'(want.port),
                        1'(want.ipv6), want.protocol, want.zone, 4'h0, StatsEventCreate};
    expected_word[1] = want.lower_addr[127:64];
    expected_word[2] = want.lower_addr[63:0];
    expected_word[3] = want.upper_addr[127:64];
    expected_word[4] = want.upper_addr[63:0];
    expected_word[5] = {want.lower_port, want.upper_port, 32'h0};
    for (int k = 0; k < 6; k++) got_word[k] = vfw_tb_event::word(seen, k);
    got_word[0][63:48] = 0;
    for (int k = 0; k < 6; k++)
      if (got_word[k] != expected_word[k])
        env.fail($sformatf("%s: beat %0d is %016h, the model's record %016h", what, k,
                           got_word[k], expected_word[k]));
    $display("STATE: %s: lower %032h.%04h upper %032h.%04h ipv6 %0d rule %0d", what,
             got.lower_addr, got.lower_port, got.upper_addr, got.upper_port, got.ipv6, got.rule);
  endfunction

  task reopen_create_v6();
    bit          ok;
    vfw_rule     rules[$];
    bit [31:0]   a, b;
    bit [31:0]   reopen_seq;
    vfw_frame    syn;
    vfw_tb_event want[$];
    vfw_frame    creates[$];
    rules.push_back(proto_rule(ProtoTcp));
    rules.push_back(proto_rule(ProtoUdp));
    state_start(rules, ok);
    if (!ok) return;
    seg_v6   = 1;
    seg_port = 16'd31001;

    open_close(0, 1000, 5000, a, b);
    if (model_state(segment(1, 8'h10, 0, 0)) != TCP_TIME_WAIT)
      env.fail("the model does not hold the connection in time_wait");

    // New flows until the connection's tracker entry is taken over
    for (int i = 0; i < 80; i++) begin
      vfw_frame f = new_udp(i % 2);
      send_spaced(f, 20);
    end
    env.drain(200);

    reopen_seq = a + 100000;
    syn = segment(1, 8'h02, reopen_seq, 0);
    send_spaced(syn, 100);
    expect_outcome(syn, ACT_FORWARD, DROP_NONE, SRC_RULE, "reopening SYN");
    send_expect(segment(0, 8'h12, 90000, reopen_seq + 1), ACT_FORWARD, DROP_NONE,
                "SYN+ACK of the reopened connection");
    send_expect(segment(1, 8'h10, reopen_seq + 1, 90001), ACT_FORWARD, DROP_NONE,
                "ACK of the reopened connection");
    finish_traffic();
    resolve_all();

    // The model's create records of the key, and the engine's TCP creates
    foreach (stats.expected[i])
      if (stats.expected[i].kind == StatsEventCreate && stats.expected[i].protocol == ProtoTcp)
        want.push_back(stats.expected[i]);
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      if (got.kind == StatsEventCreate && got.protocol == ProtoTcp) creates.push_back(env.sb.event_frames[i]);
    end
    $display("STATE: %0d TCP create records, the model expects %0d", creates.size(), want.size());
    if (want.size() != 2) env.fail($sformatf("the model expects %0d TCP creates, not 2", want.size()));
    if (creates.size() != want.size())
      env.fail($sformatf("%0d TCP create records, the model expects %0d", creates.size(),
                         want.size()));
    for (int k = 0; k < creates.size() && k < want.size(); k++)
      compare_create(creates[k], want[k], k == 0 ? "first create record" : "create record of the reopen");
    check_records("reopen");
    check_occupancy("after the reopen");
  endtask

  // ==========================================================================
  // Reopening SYN that ends in error (interface sections 7.4, 7.6 and 7.12)
  // ==========================================================================

  // One case: the connection closed to time_wait or by a RST, a reopening
  // SYN 100,000 past the edge with the error flag, then the segment that
  // the old state accepts
  task reopen_error_case(bit by_rst, int payload, bit [15:0] port);
    bit [31:0]          a, b;
    int                 ways_before, ways_after;
    longint             from;
    vfw_frame           syn, next;
    vfw_tb_conn_state_e state;
    string              what = $sformatf("%s, SYN of %0d payload bytes",
                                         by_rst ? "closed by RST" : "time_wait", payload);
    seg_port = port;
    open_close(by_rst, 32'h0001_0000 + port, 32'h0002_0000 + port, a, b);
    state = model_state(segment(1, 8'h10, 0, 0));
    if (state != (by_rst ? TCP_CLOSED : TCP_TIME_WAIT))
      env.fail($sformatf("%s: the model holds %s before the SYN", what, state.name()));
    env.cycles(200);
    read_occupancy(ways_before);

    from = env.cif.cycle;
    syn = segment(1, 8'h02, a + 100000, 0, payload);
    syn.error = 1;
    send_spaced(syn, 300);
    env.drain(200);
    read_occupancy(ways_after);
    state = model_state(segment(1, 8'h10, 0, 0));
    $display("STATE: %s: OCCUPANCY %0d before the errored SYN, %0d after, model state %s", what,
             ways_before, ways_after, state.name());
    if (ways_after != ways_before)
      env.fail($sformatf("%s: OCCUPANCY %0d after the errored SYN, %0d before", what, ways_after,
                         ways_before));
    if (state != (by_rst ? TCP_CLOSED : TCP_TIME_WAIT))
      env.fail($sformatf("%s: the model holds %s after the errored SYN", what, state.name()));

    // The segment that the old state accepts: A's ACK in time_wait, an
    // in-window RST of B after the RST close
    if (by_rst) next = segment(0, 8'h04, b + 10, 0);
    else next = segment(1, 8'h10, a, b);
    send_expect(next, ACT_FORWARD, DROP_NONE, {what, ": segment after the errored SYN"});
    env.drain(200);
    expect_left(next, 0, {what, ": segment after the errored SYN"});
    if (records_of(syn, StatsEventCreate, from) != 0 || records_of(syn, StatsEventDelete, from) != 0)
      env.fail($sformatf("%s: %0d create and %0d delete records after the errored SYN", what,
                         records_of(syn, StatsEventCreate, from),
                         records_of(syn, StatsEventDelete, from)));
  endtask

  task reopen_error();
    bit      ok;
    vfw_rule rules[$];
    rules.push_back(proto_rule(ProtoTcp));
    state_start(rules, ok);
    if (!ok) return;
    seg_v6 = 0;
    reopen_error_case(0, 0, 16'd32001);
    reopen_error_case(0, 400, 16'd32002);
    reopen_error_case(1, 0, 16'd32003);
    reopen_error_case(1, 400, 16'd32004);
    finish_traffic();
    check_records("reopen error");
    check_occupancy("after the errored reopens");
  endtask

  // ==========================================================================
  // Flush during the commit walk and during aging (interface sections 7.9,
  // 7.10 and 8.2, register chapter section 3.1)
  // ==========================================================================

  // UDP flows from port 0, every fourth one to port 53
  task open_flush_flows(int round, output string keys[$], input int period = 8);
    int from = env.sb.items[0].size();
    keys.delete();
    for (int i = 0; i < FlushFlows; i++) begin
      vfw_packet pkt = new();
      vfw_frame  f;
      pkt.protocol  = ProtoUdp;
      pkt.src_addr  = {96'h0, 8'd10, 8'(30 + round), 16'(i)};
      pkt.dst_addr  = {96'h0, 32'h0a28_0001};
      pkt.src_port  = 16'(20000 + i);
      pkt.dst_port  = (i % 4 == 0) ? 16'd53 : 16'd5000;
      pkt.frame_len = 60;
      f = pkt.build(0);
      f.min_period = period;
      env.send(0, f);
      keys.push_back(frame_key(f));
    end
    env.drain(200);
    resolve_since(0, from);
  endtask

  // Every flow's key deleted at most once, and every one deleted by a
  // record or counted in EVENT_DROPS. The table ends empty.
  task check_flushed(string keys[$], longint from, string tag);
    int        seen[string];
    int        twice = 0;
    int        missing = 0;
    int        reasons[8];
    bit [31:0] drops, status;
    int        ways;
    foreach (sweep.deleted[i]) if (sweep.deleted[i].cycle >= from) begin
      string key = sweep.deleted[i].key;
      seen[key] = seen.exists(key) ? seen[key] + 1 : 1;
      reasons[int'(sweep.deleted[i].reason) % 8]++;
    end
    foreach (keys[i]) begin
      if (!seen.exists(keys[i])) missing++;
      else if (seen[keys[i]] > 1) twice++;
    end
    env.read(SweepRegEventDrops, drops);
    env.read(RegStatus, status);
    read_occupancy(ways);
    $display("STATE: %s: %0d flows, delete records idle %0d revalidate %0d flush %0d, %0d keys with no record, %0d with more than one, EVENT_DROPS %0d, OCCUPANCY %0d, table_empty %0d",
             tag, keys.size(), reasons[DELETE_IDLE], reasons[DELETE_REVALIDATE],
             reasons[DELETE_FLUSH], missing, twice, drops, ways, status[StatusTableEmpty]);
    if (twice != 0) env.fail($sformatf("%s: %0d keys deleted more than once", tag, twice));
    if (missing > int'(drops))
      env.fail($sformatf("%s: %0d keys with no delete record and %0d records dropped", tag,
                         missing, drops));
    if (!status[StatusTableEmpty]) env.fail($sformatf("%s: STATUS.table_empty low", tag));
    if (ways != 0) env.fail($sformatf("%s: OCCUPANCY %0d after the flush", tag, ways));
  endtask

  // Flush request, then the table not ready and ready again
  task flush_now();
    bit [31:0] status;
    int        waited = 0;
    bit        ready;
    sweep.flushing = 1;
    env.set_ctrl(0, sweep.revalidate, OVERFLOW_REFUSE, 1);
    do begin
      env.read(RegStatus, status);
      waited += 8;
      env.cycles(8);
    end while (status[StatusTableReady] && waited < 4000);
    if (status[StatusTableReady]) env.fail("STATUS.table_ready stayed high after the flush");
    env.wait_table_ready(TableInitCycles * 2, ready);
    if (!ready) env.fail("table not ready after the flush");
  endtask

  task flush_walk();
    bit               ok;
    bit               caught = 0;
    bit [31:0]        word;
    vfw_rule          rules[$];
    vfw_rule          deny = proto_rule(ProtoUdp);
    vfw_load_status_t st;
    string            keys[$];
    rules.push_back(proto_rule(ProtoUdp));
    state_start(rules, ok);
    if (!ok) return;
    set_policy(OVERFLOW_REFUSE, 1);
    open_flush_flows(0, keys);
    check_occupancy("before the commit");

    // A fresh set that denies port 53, committed by hand so that the flush
    // can follow the first read that shows the commit draining
    deny.action   = ACT_DROP;
    deny.dport_lo = 16'd53;
    deny.dport_hi = 16'd53;
    rules.delete();
    rules.push_back(deny);
    rules.push_back(proto_rule(ProtoUdp));
    loader.begin_build(1, ok);
    foreach (rules[i]) if (ok) loader.add(loader.free_slot(), rules[i], ok);
    if (!ok) return;
    loader.shadow_to_model();
    sweep.revalidate_all(!sweep.generation);
    sweep.commit_open = 1;
    env.cycles(loader.tag_window);
    env.write(RegLoadCmd, 32'(LOAD_COMMIT));
    for (int i = 0; i < 4000 && !caught; i++) begin
      env.read(RegLoadStatus, word);
      caught = word[3];
    end
    if (!caught) env.fail("LOAD_STATUS never showed the commit draining");
    $display("STATE: flush at cycle %0d with LOAD_STATUS %08h", env.cif.cycle, word);
    flush_now();

    // The walk ends over the emptied table
    loader.poll(st, 1);
    sweep.generation = !sweep.generation;
    sweep.commits_made++;
    loader.commits_seen++;
    loader.build_open  = 0;
    sweep.commit_open = 0;
    sweep.walk_done();
    begin
      int old = !sweep.generation;
      foreach (loader.member[old][s]) loader.member[old][s] = 0;
    end
    env.drain(400);
    sweep.flush_done();
    check_flushed(keys, 0, "flush in the walk");
    finish_traffic();
  endtask

  function int deletes_since(longint from);
    int count = 0;
    foreach (sweep.deleted[i]) if (sweep.deleted[i].cycle >= from) count++;
    return count;
  endfunction

  // Rounds of flows sent one every 8 cycles, which age out at about that
  // rate once the first has passed its timeout. Each round is flushed a few
  // cycles later than the last after its first idle delete record, while
  // aging deletes the rest.
  task flush_aging();
    bit      ok;
    vfw_rule rules[$];
    int      rounds = plusarg_int("ROUNDS", 24);
    int      step = plusarg_int("STEP", 1);
    rules.push_back(proto_rule(ProtoUdp));
    state_start(rules, ok);
    if (!ok) return;
    set_tick(8);
    set_all_timeouts(TimeoutMax);
    set_timeout(TIMEOUT_UDP_NEW, 400);
    for (int round = 0; round < rounds; round++) begin
      string  keys[$];
      longint from = env.cif.cycle;
      int     first = sweep.deleted.size();
      open_flush_flows(round, keys);
      while (env.cif.cycle < env.sb.items[0][$].frame.first_cycle + 402 * 8) env.cycles(8);
      first = sweep.deleted.size();
      while (sweep.deleted.size() == first && env.cif.cycle - from < 40000) env.cycles(1);
      if (sweep.deleted.size() == first) begin
        env.fail($sformatf("round %0d: no idle delete record", round));
        return;
      end
      env.cycles(step * round);
      $display("STATE: round %0d: flush %0d cycles after an idle delete record, %0d idle delete records before it",
               round, env.cif.cycle - sweep.deleted[first].cycle, deletes_since(from));
      flush_now();
      env.drain(400);
      sweep.flush_done();
      check_flushed(keys, from, $sformatf("flush in aging, round %0d", round));
    end
    finish_traffic();
  endtask
endclass
