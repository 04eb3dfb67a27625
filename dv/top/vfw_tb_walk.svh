// ============================================================================
// vfw_tb_walk.svh : stateless refresh, stateless walks, eviction, re-reads
// ============================================================================

class vfw_walk_tests extends vfw_sweep_tests;
  vfw_stats_model stats;
  // Cleared by the build branch of a fork to stop the traffic branch. A
  // class member, since Verilator copies a task's locals into a fork.
  bit             streaming;

  static function bit owns_walk(string name);
    return name inside {"stateless_busy", "stateless_revalidate", "stateless_keep",
                        "evict_busy", "walk_reread"};
  endfunction

  function new(vfw_env env);
    super.new(env);
    stats = new(sweep);
  endfunction

  task run(string name);
    if (!owns_walk(name)) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "stateless_busy":       stateless_busy();
      "stateless_revalidate": stateless_revalidate();
      "stateless_keep":       stateless_keep();
      "evict_busy":           evict_busy();
      "walk_reread":          walk_reread();
      default:                ;
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Rules, builds and counters
  // ==========================================================================

  // Descriptor of a flow side's frames, for rules written in the model's
  // address form
  function vfw_tb_desc_t side_desc(vfw_flow fl, int side);
    vfw_packet pkt = fl.packet(side, fl.min_length());
    return sweep.parse(pkt.build(fl.port_of(side)));
  endfunction

  // Frames from the originators (10.x) to the responders (10.200.x.x) when
  // to_responder is set, the replies otherwise
  function vfw_rule direction_rule(vfw_flow fl, bit to_responder, bit tcp = 0);
    vfw_rule      r = allow_all();
    vfw_tb_desc_t d = side_desc(fl, 0);
    bit [127:0]   net_mask = {{112{1'b1}}, 16'h0};
    r.proto_value = tcp ? ProtoTcp : ProtoUdp;
    r.proto_mask  = 8'hff;
    if (to_responder) begin
      r.dst_value = d.dst_addr & net_mask;
      r.dst_mask  = net_mask;
    end else begin
      r.src_value = d.dst_addr & net_mask;
      r.src_mask  = net_mask;
    end
    return r;
  endfunction

  // One build: removals, then each new rule in the lowest free slot, whose
  // counters the ADD clears, then the commit
  task build_commit(bit fresh, int removes[$], vfw_rule adds[$], output bit ok,
                    output int placed[$]);
    int next = 0;
    placed.delete();
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(fresh, ok);
    foreach (removes[i]) if (ok) loader.remove(removes[i], ok);
    foreach (adds[i]) begin
      longint started = env.cif.cycle;
      if (!ok) return;
      while (next < loader.slots && (loader.member[0][next] || loader.member[1][next])) next++;
      loader.add(next, adds[i], ok);
      stats.cleared_at[next]   = started;
      stats.cleared_done[next] = env.cif.cycle;
      placed.push_back(next);
    end
    if (ok) loader.commit(ok);
  endtask

  function bit [15:0] rule_addr(int index, bit bytes);
    if (index == StatsRetired) return SweepRegRetiredPackets + (bytes ? 16'h8 : 16'h0);
    return SweepRegRuleCounterBase + 16'(16 * index) + (bytes ? 16'h8 : 16'h0);
  endfunction

  // The given pairs and the retired pair against the model once traffic
  // has drained
  task check_rule_pairs(string when, int indices[$]);
    longint packets_low[StatsPairs], packets_high[StatsPairs];
    longint bytes_low[StatsPairs], bytes_high[StatsPairs];
    int     wrong = 0;
    indices.push_back(StatsRetired);
    stats.bounds(env.sb, packets_low, packets_high, bytes_low, bytes_high);
    foreach (indices[k]) begin
      int     i = indices[k];
      longint packets, bytes;
      read_word64(rule_addr(i, 0), packets);
      read_word64(rule_addr(i, 1), bytes);
      $display("COMMIT: %s rule %0s packets %0d bytes %0d, model %0d to %0d packets", when,
               i == StatsRetired ? "retired" : $sformatf("%0d", i), packets, bytes,
               packets_low[i], packets_high[i]);
      if (packets < packets_low[i] || packets > packets_high[i] || bytes < bytes_low[i] ||
          bytes > bytes_high[i]) begin
        wrong++;
        env.fail($sformatf("%s: rule %0s packets %0d bytes %0d, model %0d to %0d packets, %0d to %0d bytes",
                           when, i == StatsRetired ? "retired" : $sformatf("%0d", i), packets,
                           bytes, packets_low[i], packets_high[i], bytes_low[i], bytes_high[i]));
      end
    end
  endtask

  // ==========================================================================
  // Flows and traffic
  // ==========================================================================

  function string flow_key(vfw_flow fl);
    bit upper;
    return sweep.key_of(side_desc(fl, 0), upper);
  endfunction

  // Create records of a key taken by the scoreboard
  function int creates_of(string key);
    int count = 0;
    foreach (env.sb.event_frames[i]) begin
      bit [63:0] word[6];
      for (int k = 0; k < 6; k++) word[k] = env.sb.event_word(env.sb.event_frames[i], k);
      if (word[0][3:0] == EVENT_CREATE && sweep.record_key(word) == key) count++;
    end
    return count;
  endfunction

  // One frame per port every period cycles, each of a random flow side that
  // sends on that port, until streaming is cleared
  task stream(vfw_flow list[$], int period, int length = 64);
    while (streaming) begin
      for (int p = 0; p < Ports; p++) begin
        vfw_flow  fl = list[$urandom_range(0, list.size() - 1)];
        vfw_frame f = fl.data(fl.orig_port == p ? 0 : 1, length);
        f.min_period = period;
        env.send(p, f);
      end
      env.cycles(period);
    end
  endtask

  // A TCP segment with no flag set, which every state refuses
  function vfw_frame flagless(vfw_flow fl, int side);
    vfw_packet pkt = fl.packet(side, fl.min_length());
    pkt.tcp_flags = 8'h00;
    pkt.seq       = fl.next_seq[side];
    pkt.ack       = fl.isn[1-side] + 1;
    pkt.payload   = 0;
    return pkt.build(fl.port_of(side));
  endfunction

  // A frame of each side of every flow, spaced, returned in send order
  task probe_flows(vfw_flow list[$], ref vfw_frame sent[$]);
    foreach (list[i])
      for (int side = 0; side < 2; side++) begin
        vfw_frame f = list[i].data(side, list[i].min_length() + 8);
        send_spaced(f, 60);
        sent.push_back(f);
      end
    env.drain();
  endtask

  // The model's decision for a frame against the one the specification
  // gives, and what the frame did at the ports
  function void expect_item(vfw_frame f, vfw_action_e action, vfw_reason_e reason,
                            vfw_source_e source, string what);
    vfw_sb_item e = item_of(f);
    if (e == null) begin
      env.fail($sformatf("%s: %s not received", what, f.describe()));
      return;
    end
    if (e.alts.size() != 0)
      env.fail($sformatf("%s: %s has %0d open outcomes after the walk", what, f.describe(),
                         e.alts.size()));
    if (e.decision.action != action || e.decision.reason != reason ||
        e.decision.source != source)
      env.fail($sformatf("%s: model decides %s %s source %s, the specification %s %s source %s",
                         what, e.decision.action.name(), e.decision.reason.name(),
                         e.decision.source.name(), action.name(), reason.name(), source.name()));
    if ((action == ACT_FORWARD) != e.tx_seen)
      env.fail($sformatf("%s: %s %s on TX", what, f.describe(), e.tx_seen ? "left" : "did not leave"));
  endfunction

  // ==========================================================================
  // A busy stateless flow outlives its timeout (interface 7.8, 7.10)
  // ==========================================================================

  // Two UDP flows of a stateless zone, one opened from each port, send both
  // ways every eighth of TIMEOUT_STATELESS for four timeouts. Aging counts
  // idle time, so neither may be deleted, nor created a second time, while
  // busy. Once quiet, each must age out within a pass of its timeout.
  task stateless_busy();
    bit        ok;
    vfw_rule   adds[$];
    int        placed[$];
    int        none[$];
    vfw_flow   list[$];
    string     keys[$];
    int        divider = 16;
    int        idle_ticks = plusarg_int("IDLE_TICKS", 100);
    int        gap = idle_ticks * divider / 16;
    longint    busy_from, busy_to;
    int        frames = 0;
    need_table(ZONE_STATELESS);
    env.set_zone(0, ZONE_STATELESS, ACT_DROP, 1);
    for (int p = 0; p < Ports; p++) list.push_back(new_flow(0, 0, p, p));
    adds.push_back(direction_rule(list[0], 1));
    adds.push_back(direction_rule(list[0], 0));
    build_commit(1, none, adds, ok, placed);
    if (!ok) return;
    set_tick(divider);
    set_all_timeouts(TimeoutMax);
    set_timeout(TIMEOUT_STATELESS, idle_ticks);
    open_flows(list);
    foreach (list[i]) keys.push_back(flow_key(list[i]));

    busy_from = env.cif.cycle;
    while (env.cif.cycle - busy_from < 4 * longint'(idle_ticks) * divider) begin
      foreach (list[i])
        for (int side = 0; side < 2; side++) begin
          vfw_frame f = list[i].data(side, 64);
          env.send(f.port, f);
          frames++;
        end
      env.cycles(gap);
    end
    busy_to = env.cif.cycle;
    env.drain();
    foreach (keys[i]) begin
      int deletes = deletes_of(keys[i], 0, env.cif.cycle);
      int creates = creates_of(keys[i]);
      $display("AGING: busy stateless flow %0d: %0d frames over %0d cycles (timeout %0d ticks of %0d cycles), %0d delete and %0d create records",
               i, frames / 2, busy_to - busy_from, idle_ticks, divider, deletes, creates);
      if (deletes != 0)
        env.fail($sformatf("busy stateless flow %0d deleted %0d times while it sent every %0d cycles",
                           i, deletes, gap));
      if (creates != 1)
        env.fail($sformatf("busy stateless flow %0d created %0d times", i, creates));
    end
    check_rule_pairs("busy stateless flows", placed);

    // Quiet: idle aging still applies
    foreach (keys[i]) begin
      bit             found;
      vfw_tb_delete_t record;
      string          key = keys[i];
      wait_deleted(key, busy_to, aging_limit(idle_ticks), found, record);
      if (!found) env.fail($sformatf("stateless flow %0d not aged once quiet", i));
      else $display("AGING: stateless flow %0d deleted (%s) %0d cycles after its last frame", i,
                    record.reason.name(), record.cycle - busy_to);
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Revalidating walk over stateless decision entries (interface 8.2)
  // ==========================================================================

  // UDP flows of a stateless zone with a decision in each direction, slot
  // 0 allowing originator to responder and slot 1 the replies. A
  // revalidating edit build removes the reply rule (CASE=reply) or the
  // forward rule (CASE=forward) while both directions carry traffic.
  // Removing the reply rule leaves the entries with the replies denied by
  // the zone's no-match drop. Removing the forward rule dooms every entry,
  // after which the replies open entries of their own.
  task stateless_revalidate();
    bit       ok;
    string    which = "reply";
    vfw_rule  adds[$];
    int       placed[$];
    int       removes[$];
    int       counted[$];
    vfw_flow  list[$];
    vfw_frame probes[$];
    bit       forward_removed;
    void'($value$plusargs("CASE=%s", which));
    env.test_name   = {"stateless_revalidate_", which};
    forward_removed = (which == "forward");
    need_table(ZONE_STATELESS);
    env.set_zone(0, ZONE_STATELESS, ACT_DROP, 1);
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 4; i++) list.push_back(new_flow(0, 0, p, i));
    adds.push_back(direction_rule(list[0], 1));
    adds.push_back(direction_rule(list[0], 0));
    build_commit(1, removes, adds, ok, placed);
    if (!ok) return;
    counted = placed;
    open_flows(list);
    resolve_all();
    set_policy(OVERFLOW_REFUSE, 1);

    adds.delete();
    removes.push_back(placed[forward_removed ? 0 : 1]);
    streaming = 1;
    fork
      stream(list, 12);
      begin
        build_commit(0, removes, adds, ok, placed);
        streaming = 0;
      end
    join
    env.drain();
    if (!ok) return;
    print_outcomes("COMMIT");

    // After the walk
    probe_flows(list, probes);
    foreach (probes[i]) begin
      bit reply = (i % 2 == 1);
      if (forward_removed && !reply)
        expect_item(probes[i], ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, "originator after the walk");
      else if (!forward_removed && reply)
        expect_item(probes[i], ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, "reply after the walk");
      else expect_item(probes[i], ACT_FORWARD, DROP_NONE, SRC_RULE, "allowed side after the walk");
    end
    check_events_done(forward_removed ? list.size() : 0, DELETE_REVALIDATE);
    check_rule_pairs({"stateless revalidate ", which}, counted);
    finish_traffic();
    check_occupancy("after the stateless revalidation");
  endtask

  // ==========================================================================
  // Keep commit over stateless entries held in the tracker (8.2, R10)
  // ==========================================================================

  // Sixteen UDP flows of a stateless zone with a decision per direction
  // (slot 0 forward, slot 1 replies, slot 2 everything) carry traffic on
  // both ports while a keep edit build removes slots 0 and 1, so that the
  // walk meets entries that frames hold in the tracker. Both directions
  // are then retired: each frame keeps forwarding, reports source 5 with
  // no rule, and counts against the retired-rule pair and not slot 2.
  task stateless_keep();
    bit       ok;
    vfw_rule  adds[$];
    int       placed[$];
    int       removes[$];
    int       counted[$];
    vfw_flow  list[$];
    vfw_frame probes[$];
    longint   retired_before, retired_after;
    longint   probe_frames = 0;
    need_table(ZONE_STATELESS);
    env.set_zone(0, ZONE_STATELESS, ACT_DROP, 1);
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 8; i++) list.push_back(new_flow(0, 0, p, i));
    adds.push_back(direction_rule(list[0], 1));
    adds.push_back(direction_rule(list[0], 0));
    adds.push_back(allow_all());
    build_commit(1, removes, adds, ok, placed);
    if (!ok) return;
    counted = placed;
    open_flows(list);
    resolve_all();
    set_policy(OVERFLOW_REFUSE, 0);

    adds.delete();
    removes.push_back(placed[0]);
    removes.push_back(placed[1]);
    streaming = 1;
    fork
      stream(list, 10);
      begin
        build_commit(0, removes, adds, ok, placed);
        streaming = 0;
      end
    join
    env.drain();
    if (!ok) return;
    print_outcomes("COMMIT");

    read_word64(SweepRegRetiredPackets, retired_before);
    probe_flows(list, probes);
    read_word64(SweepRegRetiredPackets, retired_after);
    foreach (probes[i]) begin
      vfw_sb_item e = item_of(probes[i]);
      expect_item(probes[i], ACT_FORWARD, DROP_NONE, SRC_DEFAULT, "retired direction");
      if (e != null && (e.decision.rule_valid || e.decision.rule != 1023))
        env.fail($sformatf("retired direction: model gives rule %0d valid %0d", e.decision.rule,
                           e.decision.rule_valid));
      probe_frames++;
    end
    $display("COMMIT: retired-rule packets rose by %0d for %0d frames of retired directions",
             retired_after - retired_before, probe_frames);
    if (retired_after - retired_before != probe_frames)
      env.fail($sformatf("retired-rule packets rose by %0d, %0d frames of retired directions",
                         retired_after - retired_before, probe_frames));
    check_rule_pairs("stateless keep", counted);
    finish_traffic();
    check_occupancy("after the stateless keep commit");
  endtask

  // ==========================================================================
  // Evictions while inserts arrive back to back on both ports (7.10)
  // ==========================================================================

  // The layout table is filled under refuse and left idle past EVICT_IDLE.
  // Under evict, both ports then offer new UDP flows at the ACL's rate
  // between them, so that inserts queue behind each evicting insert, with
  // hits on a hot set of connections in between, whose updates keep the
  // table's write side busy. Every victim must have been idle, the hot set
  // must survive, every eviction's way must be taken by an admitted flow,
  // and OCCUPANCY must follow the model.
  localparam int EvictIdleTicks = 8;

  vfw_frame hot[Ports][$];

  // One hit on every hot connection of both ports, spaced over the gap
  task refresh_hot(int gap);
    for (int p = 0; p < Ports; p++)
      foreach (hot[p][i]) begin
        vfw_frame f = again(hot[p][i]);
        f.min_period = gap / hot[p].size();
        env.send(p, f);
      end
  endtask

  // A UDP flow over IPv6 of a random tuple, which takes an aligned pair
  function vfw_frame new_udp6(int port);
    vfw_packet pkt = new();
    pkt.l3        = L3_IPV6;
    pkt.protocol  = ProtoUdp;
    pkt.src_addr  = {16'h2001, 16'h0db8, 16'(100 + port), 48'h0, 32'($urandom())};
    pkt.dst_addr  = {16'h2001, 16'h0db8, 16'd200, 48'h0, 32'($urandom())};
    pkt.src_port  = 16'($urandom_range(1024, 65535));
    pkt.dst_port  = 16'($urandom_range(1, 1023));
    pkt.frame_len = 80;
    return pkt.build(port);
  endfunction

  bit ipv6_keys[string];
  int admitted = 0;
  int admitted_ways = 0;
  int offered = 0;

  // 24 new flows from each port, two hot hits after each, then a pause
  // long enough for the new flows to pass EVICT_IDLE with the hot set busy
  task evict_round(int period, int v6_every);
    vfw_frame batch[$];
    int       from[Ports];
    for (int p = 0; p < Ports; p++) from[p] = env.sb.items[p].size();
    for (int i = 0; i < 24; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f = (v6_every > 0 && i % v6_every == 0) ? new_udp6(p) : new_udp(p);
        f.min_period = period;
        env.send(p, f);
        batch.push_back(f);
        for (int k = 0; k < 2; k++) begin
          f = again(hot[p][(2 * i + k) % hot[p].size()]);
          env.send(p, f);
        end
      end
    env.drain(60);
    for (int p = 0; p < Ports; p++) resolve_since(p, from[p]);
    foreach (batch[i]) begin
      bit ipv6 = batch[i].length() == 80;
      if (ipv6) ipv6_keys[frame_key(batch[i])] = 1;
      if (left(batch[i])) begin
        admitted++;
        admitted_ways += ipv6 ? 2 : 1;
      end
    end
    offered += batch.size();
    for (int k = 0; k < 3; k++) begin
      refresh_hot(160);
      env.cycles(200);
    end
    env.drain(60);
  endtask

  task evict_busy();
    int period = plusarg_int("PERIOD", 4);
    int v6_every = plusarg_int("V6_EVERY", 3);
    int evicted_ways = 0;
    bit ok;
    int refused;
    int ways;
    int evicted;
    stateful_setup(ok);
    if (!ok) return;
    check_capacity();
    set_tick(64);
    set_all_timeouts(TimeoutMax);
    set_policy(OVERFLOW_REFUSE);
    set_evict_idle(EvictIdleTicks);
    fill_table(sweep.conn_limit * 3 / 2, refused);

    // Hot set: connections opened from port 0 and their replies from port 1
    foreach (env.sb.items[0][i]) begin
      vfw_sb_item e = env.sb.items[0][i];
      vfw_packet  pkt;
      if (hot[0].size() >= 16 || !e.tx_seen) continue;
      if (!sweep.conns.exists(frame_key(e.frame))) continue;
      hot[0].push_back(e.frame);
      pkt = new();
      pkt.protocol  = ProtoUdp;
      pkt.src_addr  = e.desc.dst_addr;
      pkt.dst_addr  = e.desc.src_addr;
      pkt.src_port  = e.desc.dst_port;
      pkt.dst_port  = e.desc.src_port;
      pkt.frame_len = 60;
      hot[1].push_back(pkt.build(1));
    end
    refresh_hot(160);
    env.drain(120);
    env.cycles((EvictIdleTicks + 1) * 64);
    refresh_hot(160);
    env.drain(60);
    // Both ports' misses may fill the tracker, so that a hit finds no
    // entry, and inserts held behind evictions may fill the reorder
    // windows, which the specification does not bound
    sweep.busy_possible = 1;
    sweep.busy_hits     = 1;
    foreach (env.sb.port_window_full[p]) env.sb.port_window_full[p] = 1;
    set_policy(OVERFLOW_EVICT);
    for (int round = 0; round < plusarg_int("ROUNDS", 12); round++) evict_round(period, v6_every);

    // A keep commit whose walk visits every connection while the rounds go on
    begin
      vfw_rule adds[$];
      int      none[$];
      int      placed[$];
      adds.push_back(allow_all());
      streaming = 1;
      fork
        while (streaming) evict_round(period, v6_every);
        begin
          build_commit(1, none, adds, ok, placed);
          streaming = 0;
        end
      join
    end
    evicted = sweep.deletes_by_reason[DELETE_EVICT];
    foreach (sweep.deleted[i])
      if (sweep.deleted[i].reason == DELETE_EVICT)
        evicted_ways += ipv6_keys.exists(sweep.deleted[i].key) ? 2 : 1;
    read_occupancy(ways);
    $display("TABLE: evict under back-to-back inserts, %0d ways of %0d, %0d of %0d new flows admitted (%0d ways), %0d evictions (%0d ways)",
             ways, sweep.conn_limit, admitted, offered, admitted_ways, evicted, evicted_ways);
    if (evicted == 0) env.fail("no connection was evicted");
    // No connection is deleted here but by eviction, so each evicted way
    // is taken by its insert's retry or by a later insert
    if (admitted_ways < evicted_ways)
      env.fail($sformatf("%0d ways taken by admitted flows against %0d ways evicted", admitted_ways,
                         evicted_ways));
    for (int p = 0; p < Ports; p++)
      foreach (hot[p][i]) if (!sweep.conns.exists(frame_key(hot[p][i])))
        env.fail($sformatf("hot connection %s was deleted", hot[p][i].describe()));
    finish_traffic();
    check_occupancy("after back-to-back evictions");
    for (int p = 0; p < Ports; p++) begin
      longint full;
      env.read_counter(p, DROP_WINDOW_FULL, full);
      $display("TABLE: port %0d frames refused as window_full %0d", p, full);
    end
    flush_while_evicting(period);
  endtask

  // A flush requested in the middle of a burst of evicting inserts, which
  // stops allocation while retries are due. Every frame of the burst may
  // meet the flush (section 7.9), the table must come back ready and
  // empty, and new flows are then admitted.
  task flush_while_evicting(int period);
    bit        ok;
    bit [31:0] status;
    int        waited = 0;
    int        admitted = 0;
    vfw_frame  after[$];
    sweep.flushing = 1;
    for (int i = 0; i < 24; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f = new_udp(p);
        f.min_period = period;
        env.send(p, f);
      end
    env.cycles(12 * period);
    env.set_ctrl(0, 0, OVERFLOW_EVICT, 1);
    do begin
      env.read(RegStatus, status);
      env.cycles(8);
      waited += 8;
    end while (status[StatusTableReady] && waited < 4000);
    if (status[StatusTableReady]) env.fail("STATUS.table_ready stayed high after the flush");
    env.wait_table_ready(TableInitCycles * 4, ok);
    if (!ok) env.fail("table not ready after a flush among evicting inserts");
    env.drain();
    sweep.flush_done();
    env.read(RegStatus, status);
    if (!status[StatusTableEmpty]) env.fail("STATUS.table_empty low after the flush");
    for (int i = 0; i < 16; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f = new_udp(p);
        f.min_period = period;
        env.send(p, f);
        after.push_back(f);
      end
    env.drain(120);
    resolve_all();
    foreach (after[i]) if (left(after[i])) admitted++;
    $display("TABLE: flush among evicting inserts done in %0d cycles, %0d of %0d new flows admitted after it",
             waited, admitted, after.size());
    if (admitted != after.size())
      env.fail($sformatf("%0d of %0d new flows admitted into the flushed table", admitted,
                         after.size()));
    finish_traffic();
    check_occupancy("after the flush among evicting inserts");
  endtask

  // ==========================================================================
  // Frames that re-read after the walk's release, generation 1 in force
  // ==========================================================================

  // TCP connections of a stateful zone made under generation 0, which has
  // no rule, so the zone's no-match forward opens them. A revalidating
  // fresh build denies the originators of a third of them and allows the
  // rest through slot 1, and its commit puts generation 1 in force. Both
  // ports meanwhile send bursts of a refused segment and two ACKs on one
  // connection at a time, so that frames wait for the walk's lock and the
  // first of them to re-read is dropped without an ACL lookup. Forwarded
  // frames are mirrored, so their copies show rule and generation.
  task walk_reread();
    bit       ok;
    vfw_rule  adds[$];
    vfw_rule  deny;
    int       placed[$];
    int       removes[$];
    vfw_flow  list[$];
    vfw_frame probes[$];
    int       doomed = 0;
    bit       udp = (plusarg_int("UDP", 0) != 0);
    if (udp) env.test_name = "walk_reread_udp";
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 1, ACT_FORWARD);
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 12; i++) list.push_back(new_flow(!udp, 0, p, i));
    open_flows(list);
    resolve_all();
    set_policy(OVERFLOW_REFUSE, 1);

    // Originator ports 20000 + 64 p + i, doomed for i below 4
    for (int p = 0; p < Ports; p++) begin
      deny = new();
      deny.action      = ACT_DROP;
      deny.proto_value = udp ? ProtoUdp : ProtoTcp;
      deny.proto_mask  = 8'hff;
      deny.sport_lo    = 16'(20000 + 64 * p);
      deny.sport_hi    = 16'(20000 + 64 * p + 3);
      deny.dport_lo    = list[0].l4port[1];
      deny.dport_hi    = list[0].l4port[1];
      adds.push_back(deny);
    end
    adds.push_back(allow_all());
    foreach (list[i]) if ((list[i].l4port[0] - 20000) % 64 < 4) doomed++;

    streaming = 1;
    fork
      while (streaming) begin
        vfw_flow fl = list[$urandom_range(0, list.size() - 1)];
        int      side = $urandom_range(0, 1);
        int      port = fl.port_of(side);
        vfw_frame f = flagless(fl, side);
        env.send(port, f);
        for (int k = 0; k < 2; k++) begin
          f = fl.data(side, fl.min_length());
          env.send(port, f);
        end
        env.cycles(14);
      end
      begin
        build_commit(1, removes, adds, ok, placed);
        streaming = 0;
      end
    join
    env.drain();
    if (!ok) return;
    print_outcomes("COMMIT");
    if (env.model.generation != 1) env.fail("generation 0 in force after the commit");

    probe_flows(list, probes);
    foreach (probes[i]) begin
      vfw_flow    fl = list[i / 2];
      vfw_sb_item e = item_of(probes[i]);
      if ((fl.l4port[0] - 20000) % 64 >= 4)
        expect_item(probes[i], ACT_FORWARD, DROP_NONE, SRC_CONN, "kept flow after the walk");
      else if (!udp)
        expect_item(probes[i], ACT_DROP, DROP_TCP_NO_CONN, SRC_CONN, "doomed flow after the walk");
      // A reply of a doomed UDP flow opens a connection of its own, which
      // the originator's frames then hit
      else if (i % 2 == 1 && (e == null || e.decision.action != ACT_FORWARD || !e.tx_seen))
        env.fail($sformatf("reply of a doomed flow after the walk: %s not forwarded",
                           probes[i].describe()));
    end
    check_events_done(doomed, DELETE_REVALIDATE);
    finish_traffic();
    check_occupancy("after the re-read walk");
  endtask
endclass
