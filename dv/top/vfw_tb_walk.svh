// ============================================================================
// vfw_tb_walk.svh : stateless refresh, stateless walks, eviction, re-reads
// ============================================================================

class vfw_walk_tests extends vfw_sweep_tests;
  vfw_stats_model stats;
  // Cleared by the build branch of a fork to stop the traffic branch. A
  // class member, since Verilator copies a task's locals into a fork.
  bit             streaming;
  // Flows of the traffic branches, class members for the same reason
  vfw_flow        walk_flows[$];

  static function bit owns_walk(string name);
    return name inside {"stateless_busy", "stateless_revalidate", "stateless_keep",
                        "evict_busy", "walk_reread", "reopen_walk", "walk_lock_wait"};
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
      "reopen_walk":          reopen_walk();
      "walk_lock_wait":       walk_lock_wait();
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

  // ==========================================================================
  // Reopening SYNs of closed connections during a revalidating walk
  // ==========================================================================

  // Event types that the walk tests enable: create and delete, so that the
  // deny records of refused SYNs never push a delete record out of the
  // event buffer
  localparam bit [3:0]  WalkEventMask    = 4'h6;
  localparam bit [15:0] WalkRegEventMask = 16'h0500;

  // Closed connections of the reopen test, per originating port, and those
  // of them whose originators the new set denies
  localparam int ReopenFlowsPerPort  = 24;
  localparam int ReopenDoomedPerPort = 16;

  // Distance of a flow's reopening SYN past its originator's edge
  localparam bit [31:0] ReopenSeqStep = 32'd100000;

  function vfw_frame segment(vfw_flow fl, int side, byte unsigned flags, bit [31:0] seq,
                             bit [31:0] ack);
    vfw_packet pkt = fl.packet(side, fl.min_length());
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.payload   = 0;
    return pkt.build(fl.port_of(side));
  endfunction

  // The originator's plain SYN that reopens a flow in time_wait (interface
  // section 7.6, rule 10), the same for every repeat
  function vfw_frame reopen_syn(vfw_flow fl);
    vfw_packet pkt = fl.packet(0, fl.min_length() + 4);
    pkt.tcp_flags = 8'h02;
    pkt.seq       = fl.next_seq[0] + ReopenSeqStep;
    pkt.ack       = 0;
    pkt.payload   = 0;
    pkt.set_wscale(14);
    return pkt.build(fl.orig_port);
  endfunction

  function bit reopen_doomed(vfw_flow fl);
    return (fl.l4port[0] - 20000) % 64 < ReopenDoomedPerPort;
  endfunction

  // FIN of the originator, FIN of the responder, and the originator's ACK
  // of the second FIN take every flow to time_wait, each round spaced so
  // that its frames have committed before the next
  task close_flows(vfw_flow list[$]);
    for (int step = 0; step < 3; step++) begin
      foreach (list[i]) begin
        vfw_flow  fl = list[i];
        int       side = (step == 1);
        vfw_frame f = segment(fl, side, step < 2 ? 8'h11 : 8'h10, fl.next_seq[side],
                              fl.next_seq[1 - side]);
        if (step < 2) fl.next_seq[side] += 1;
        f.min_period = 12;
        env.send(f.port, f);
      end
      env.drain(200);
    end
  endtask

  // Reopening SYNs of the flows that originate on one port, in turn, one
  // every period cycles, until streaming is cleared. The first flow and a
  // start delay of up to 64 cycles are drawn, so that each seed meets the
  // walk with other SYNs in flight.
  task reopen_stream(int port, int period);
    int next = $urandom_range(0, walk_flows.size() - 1);
    env.cycles($urandom_range(0, 63));
    while (streaming) begin
      vfw_flow  fl = walk_flows[next % walk_flows.size()];
      vfw_frame f;
      next++;
      if (fl.orig_port != port) continue;
      while (streaming && env.rx[port].queue.size() >= 2) env.cycles(1);
      f = reopen_syn(fl);
      f.min_period = period;
      env.send(port, f);
    end
  endtask

  // A reopening SYN of the key that left on TX with its first beat between
  // two cycles
  function bit reopen_left(string key, longint from, longint to);
    for (int p = 0; p < Ports; p++)
      foreach (env.sb.items[p][i]) begin
        vfw_sb_item e = env.sb.items[p][i];
        bit         upper;
        if (e.frame.first_cycle <= from || e.frame.first_cycle >= to || !e.tx_seen) continue;
        if (e.desc.protocol != ProtoTcp || !sweep.plain_syn(e.desc)) continue;
        if (sweep.key_of(e.desc, upper) == key) return 1;
      end
    return 0;
  endfunction

  // Between two create records of a key there is a delete record of it, or
  // a reopening SYN of it that left
  function void check_creates(string keys[$]);
    int repeated = 0;
    foreach (keys[k]) begin
      longint created;
      created = -1;
      foreach (env.sb.event_frames[i]) begin
        bit [63:0] word[6];
        longint    at;
        at = env.sb.event_frames[i].first_cycle;
        for (int w = 0; w < 6; w++) word[w] = env.sb.event_word(env.sb.event_frames[i], w);
        if (sweep.record_key(word) != keys[k]) continue;
        if (word[0][3:0] == EVENT_DELETE) created = -1;
        else if (word[0][3:0] == EVENT_CREATE) begin
          if (created >= 0 && !reopen_left(keys[k], created, at))
            env.fail($sformatf("%s created at %0d and again at %0d with no delete or reopening SYN between",
                               keys[k], created, at));
          if (created >= 0) repeated++;
          created = at;
        end
      end
    end
    $display("COMMIT: %0d creates of a live key, each after a reopening SYN that left", repeated);
  endfunction

  // The ports do not show when the walk reaches a connection, so the doomed
  // connections with a reopening SYN begun shortly before their delete
  // record are counted
  localparam int ReopenNearCycles = 64;

  function void near_syns(string keys[$]);
    int near = 0;
    foreach (keys[k]) begin
      longint deleted_at;
      bit     found;
      deleted_at = -1;
      found      = 0;
      foreach (sweep.deleted[i])
        if (sweep.deleted[i].key == keys[k] && sweep.deleted[i].reason == DELETE_REVALIDATE)
          deleted_at = sweep.deleted[i].cycle;
      if (deleted_at < 0) continue;
      for (int p = 0; p < Ports; p++)
        foreach (env.sb.items[p][i]) begin
          vfw_sb_item e = env.sb.items[p][i];
          bit         upper;
          if (e.frame.first_cycle > deleted_at ||
              e.frame.first_cycle + ReopenNearCycles < deleted_at) continue;
          if (e.desc.protocol == ProtoTcp && sweep.plain_syn(e.desc) &&
              sweep.key_of(e.desc, upper) == keys[k]) found = 1;
        end
      if (found) near++;
    end
    $display("COMMIT: %0d doomed connections had a reopening SYN begun within %0d cycles before their delete record",
             near, ReopenNearCycles);
  endfunction

  // TCP connections of a stateful zone, closed by FIN and ACK into
  // time_wait. A revalidating fresh build denies the originators of two
  // thirds of them. From its commit until LOAD_STATUS shows the walk ended,
  // both ports send the reopening SYN of every flow in turn at about the
  // ACL's rate, so that SYNs wait for their lookups while the walk reaches
  // their connections. Afterwards a doomed flow's segments find no
  // connection and its SYN is denied, a kept flow completes a handshake on
  // its reopened connection, and once the timeouts are cut every
  // connection ages out.
  task reopen_walk();
    bit       ok;
    vfw_rule  rules[$];
    vfw_rule  deny;
    string    keys[$];
    int       doomed = 0;
    int       reopened = 0;
    longint   cut;
    longint   counts[Ports][16];
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 1);
    env.write(WalkRegEventMask, 32'(WalkEventMask));
    stats.event_mask = WalkEventMask;
    set_tick(64);
    set_all_timeouts(TimeoutMax);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    walk_flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < ReopenFlowsPerPort; i++) walk_flows.push_back(new_flow(1, 0, p, i));
    open_flows(walk_flows);
    close_flows(walk_flows);
    resolve_all();
    sweep.settle(env.cif.cycle);
    foreach (walk_flows[i]) begin
      string key = flow_key(walk_flows[i]);
      keys.push_back(key);
      if (reopen_doomed(walk_flows[i])) doomed++;
      if (!sweep.conns.exists(key) || sweep.conns[key].state != TCP_TIME_WAIT)
        env.fail($sformatf("flow %0d not in time_wait in the model after its close", i));
    end
    check_occupancy("with every flow in time_wait");
    set_policy(OVERFLOW_REFUSE, 1);

    // Originator source ports 20000 + 64 p + i, denied for the first of each port
    rules.delete();
    for (int p = 0; p < Ports; p++) begin
      deny = new();
      deny.action      = ACT_DROP;
      deny.proto_value = ProtoTcp;
      deny.proto_mask  = 8'hff;
      deny.sport_lo    = 16'(20000 + 64 * p);
      deny.sport_hi    = 16'(20000 + 64 * p + ReopenDoomedPerPort - 1);
      deny.dport_lo    = walk_flows[0].l4port[1];
      deny.dport_hi    = walk_flows[0].l4port[1];
      rules.push_back(deny);
    end
    rules.push_back(allow_all());

    streaming = 1;
    fork
      begin
        // The SYNs start once the commit is in force
        bit previous = sweep.generation;
        while (streaming && sweep.generation == previous) env.cycles(1);
        fork
          reopen_stream(0, 8);
          reopen_stream(1, 8);
        join
      end
      begin
        load_rules(rules, ok);
        streaming = 0;
      end
    join
    env.drain();
    if (!ok) return;
    resolve_all();
    print_outcomes("COMMIT");
    check_occupancy("after the walk");

    // Doomed flows: no connection, and a SYN denied by the new set
    foreach (walk_flows[i]) begin
      vfw_flow  fl = walk_flows[i];
      vfw_frame f;
      if (!reopen_doomed(fl)) continue;
      f = segment(fl, 0, 8'h10, fl.next_seq[0], fl.next_seq[1]);
      send_spaced(f, 40);
      expect_item(f, ACT_DROP, DROP_TCP_NO_CONN, SRC_CONN, "originator ACK of a denied flow");
      f = segment(fl, 1, 8'h10, fl.next_seq[1], fl.next_seq[0]);
      send_spaced(f, 40);
      expect_item(f, ACT_DROP, DROP_TCP_NO_CONN, SRC_CONN, "responder ACK of a denied flow");
      f = reopen_syn(fl);
      send_spaced(f, 40);
      expect_item(f, ACT_DROP, DROP_ACL_DENY, SRC_RULE, "SYN of a denied flow");
    end

    // Kept flows: the SYN again, then the handshake on the reopened connection
    foreach (walk_flows[i]) begin
      vfw_flow   fl = walk_flows[i];
      vfw_frame  f;
      bit [31:0] syn_end = fl.next_seq[0] + ReopenSeqStep + 1;
      bit [31:0] reply = fl.isn[1] + ReopenSeqStep;
      if (reopen_doomed(fl)) continue;
      f = reopen_syn(fl);
      send_spaced(f, 40);
      if (!left(f)) env.fail($sformatf("SYN of a kept flow after the walk: %s did not leave",
                                       f.describe()));
      else reopened++;
      begin
        vfw_packet pkt = fl.packet(1, fl.min_length() + 4);
        pkt.tcp_flags = 8'h12;
        pkt.seq       = reply;
        pkt.ack       = syn_end;
        pkt.payload   = 0;
        pkt.set_wscale(14);
        f = pkt.build(fl.port_of(1));
      end
      send_spaced(f, 40);
      expect_item(f, ACT_FORWARD, DROP_NONE, SRC_CONN, "SYN+ACK of a kept flow");
      f = segment(fl, 0, 8'h10, syn_end, reply + 1);
      send_spaced(f, 40);
      expect_item(f, ACT_FORWARD, DROP_NONE, SRC_CONN, "ACK of a kept flow");
    end
    finish_traffic();
    check_events_done(doomed, DELETE_REVALIDATE);
    check_creates(keys);
    near_syns(keys);
    check_occupancy("after the handshakes");

    // Short timeouts: every connection ages out
    cut = env.cif.cycle;
    set_all_timeouts(4);
    foreach (keys[i])
      if (sweep.conns.exists(keys[i])) begin
        bit             found;
        vfw_tb_delete_t record;
        // A copy, since Verilator frees an element of a task's string array
        // twice when it is passed to a task with timing
        string          key = keys[i];
        wait_deleted(key, cut, aging_limit(4), found, record);
        if (!found) env.fail($sformatf("%s not aged once the timeouts were cut", key));
      end
    env.cycles(2000);
    check_occupancy("after aging");
    for (int p = 0; p < Ports; p++)
      for (int b = 1; b < 16; b++) env.read_counter(p, b, counts[p][b]);
    $display("COMMIT: %0d flows, %0d doomed, %0d kept and reopened, revalidated %0d, acl_deny %0d, tcp_no_conn %0d, classifier_busy %0d",
             walk_flows.size(), doomed, reopened,
             counts[0][DROP_REVALIDATED] + counts[1][DROP_REVALIDATED],
             counts[0][DROP_ACL_DENY] + counts[1][DROP_ACL_DENY],
             counts[0][DROP_TCP_NO_CONN] + counts[1][DROP_TCP_NO_CONN],
             counts[0][DROP_CLASSIFIER_BUSY] + counts[1][DROP_CLASSIFIER_BUSY]);
  endtask

  // ==========================================================================
  // Frames that meet the walk's lock of a connection it deletes
  // ==========================================================================

  // UDP flows of the lock test per originating port, and those of them that
  // the new set denies in both directions
  localparam int LockFlowsPerPort  = 64;
  localparam int LockDoomedPerPort = 16;

  function bit lock_doomed(vfw_flow fl);
    return (fl.l4port[0] - 20000) % 64 < LockDoomedPerPort;
  endfunction

  // One port at line rate until streaming is cleared: every third frame
  // the next doomed flow, the others the next kept flow. The doomed flows'
  // misses after their deletes then stay below the ACL's rate. The first
  // flows (lock_first, the same on both ports, which stay half the list
  // apart) and a start delay of up to 64 cycles are drawn, so that each seed
  // meets the walk's locks with other frames in flight.
  int lock_first;

  task lock_stream(int port, vfw_flow doomed[$], vfw_flow kept[$]);
    int next_doomed = port * doomed.size() / 2 + lock_first;
    int next_kept = port * kept.size() / 2 + lock_first;
    int count = 0;
    env.cycles($urandom_range(0, 63));
    while (streaming) begin
      vfw_flow fl;
      if (env.rx[port].queue.size() >= 2) begin
        env.cycles(1);
        continue;
      end
      if (count++ % 3 == 0) fl = doomed[next_doomed++ % doomed.size()];
      else fl = kept[next_kept++ % kept.size()];
      env.send(port, fl.data(fl.orig_port == port ? 0 : 1, fl.min_length()));
    end
  endtask

  // Once a frame of a doomed key was dropped, no later frame of it leaves
  // (interface section 7.7, rule 6). Frames of one key on the two ports may
  // reach the lookup in either order when their first beats lie within
  // PortsOrderSlack cycles.
  localparam int PortsOrderSlack = 24;

  function void check_doomed_order(string key, longint from, output int left_count,
                                   output int dropped_count);
    vfw_sb_item first_drop[Ports];
    left_count    = 0;
    dropped_count = 0;
    for (int p = 0; p < Ports; p++) first_drop[p] = null;
    for (int p = 0; p < Ports; p++)
      foreach (env.sb.items[p][i]) begin
        vfw_sb_item e = env.sb.items[p][i];
        bit         upper;
        if (e.frame.first_cycle < from || sweep.key_of(e.desc, upper) != key) continue;
        if (e.tx_seen || e.host_seen) left_count++;
        else begin
          if (first_drop[p] == null) first_drop[p] = e;
          dropped_count++;
        end
      end
    for (int p = 0; p < Ports; p++)
      foreach (env.sb.items[p][i]) begin
        vfw_sb_item e = env.sb.items[p][i];
        bit         upper;
        if (e.frame.first_cycle < from || !(e.tx_seen || e.host_seen)) continue;
        if (sweep.key_of(e.desc, upper) != key) continue;
        if (first_drop[p] != null && e.seq > first_drop[p].seq)
          env.fail($sformatf("%s left after the drop of %s, same port", e.frame.describe(),
                             first_drop[p].frame.describe()));
        if (first_drop[1 - p] != null &&
            e.frame.first_cycle > first_drop[1 - p].frame.first_cycle + PortsOrderSlack)
          env.fail($sformatf("%s left after the drop of %s, other port", e.frame.describe(),
                             first_drop[1 - p].frame.describe()));
      end
  endfunction

  // Many UDP connections of a stateful zone, so that the tracker cannot keep
  // them all and the walk takes the lock of most of them itself. Both ports
  // send the doomed flows in turn at line rate from before the build until
  // LOAD_STATUS shows the walk ended, so that frames arrive while the walk
  // holds their connections' locks. The ports do not show the lock, so the
  // frames dropped as revalidated and the misses of the new set are counted
  // and printed. Afterwards each doomed frame is a miss that the new set
  // denies by its own rule, and each kept flow is mirrored with the new
  // rule and generation.
  task walk_lock_wait();
    bit       ok;
    vfw_rule  adds[$];
    vfw_rule  deny;
    vfw_rule  allow;
    int       placed[$];
    int       removes[$];
    vfw_flow  doomed_flows[$];
    vfw_flow  kept_flows[$];
    string    doomed_keys[$];
    vfw_frame probes[$];
    longint   from;
    longint   counted[Ports][16];
    longint   after[Ports][16];
    int       left_total = 0;
    int       dropped_total = 0;
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 0);
    env.write(WalkRegEventMask, 32'(WalkEventMask));
    stats.event_mask = WalkEventMask;
    adds.push_back(allow_all());
    build_commit(1, removes, adds, ok, placed);
    if (!ok) return;
    walk_flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < LockFlowsPerPort; i++) walk_flows.push_back(new_flow(0, 0, p, i));
    open_flows(walk_flows);
    resolve_all();
    sweep.settle(env.cif.cycle);
    foreach (walk_flows[i]) begin
      if (!established(walk_flows[i]))
        env.fail($sformatf("flow %0d not established in the model", i));
      if (lock_doomed(walk_flows[i])) begin
        doomed_flows.push_back(walk_flows[i]);
        doomed_keys.push_back(flow_key(walk_flows[i]));
      end else kept_flows.push_back(walk_flows[i]);
    end
    set_policy(OVERFLOW_REFUSE, 1);

    // Both directions of the doomed flows denied, the rest allowed and mirrored
    adds.delete();
    for (int p = 0; p < Ports; p++)
      for (int reply = 0; reply < 2; reply++) begin
        bit [15:0] low = 16'(20000 + 64 * p);
        bit [15:0] high = 16'(20000 + 64 * p + LockDoomedPerPort - 1);
        bit [15:0] service = walk_flows[0].l4port[1];
        deny = new();
        deny.action      = ACT_DROP;
        deny.proto_value = ProtoUdp;
        deny.proto_mask  = 8'hff;
        deny.sport_lo    = reply ? service : low;
        deny.sport_hi    = reply ? service : high;
        deny.dport_lo    = reply ? low : service;
        deny.dport_hi    = reply ? high : service;
        adds.push_back(deny);
      end
    allow = allow_all();
    allow.mirror = 1;
    adds.push_back(allow);

    for (int p = 0; p < Ports; p++)
      for (int b = 1; b < 16; b++) env.read_counter(p, b, counted[p][b]);
    from = env.cif.cycle;
    lock_first = $urandom_range(0, 63);
    streaming = 1;
    fork
      lock_stream(0, doomed_flows, kept_flows);
      lock_stream(1, doomed_flows, kept_flows);
      begin
        env.cycles(300);
        build_commit(1, removes, adds, ok, placed);
        streaming = 0;
      end
    join
    env.drain();
    if (!ok) return;
    for (int p = 0; p < Ports; p++)
      for (int b = 1; b < 16; b++) env.read_counter(p, b, after[p][b]);
    print_outcomes("COMMIT");

    foreach (doomed_keys[k]) begin
      int left_count, dropped_count;
      check_doomed_order(doomed_keys[k], from, left_count, dropped_count);
      left_total += left_count;
      dropped_total += dropped_count;
    end
    $display("COMMIT: %0d doomed flows, %0d of their frames left and %0d dropped during the walk, %0d dropped as revalidated and %0d as misses denied by the new set",
             doomed_flows.size(), left_total, dropped_total,
             (after[0][DROP_REVALIDATED] - counted[0][DROP_REVALIDATED]) +
             (after[1][DROP_REVALIDATED] - counted[1][DROP_REVALIDATED]),
             (after[0][DROP_ACL_DENY] - counted[0][DROP_ACL_DENY]) +
             (after[1][DROP_ACL_DENY] - counted[1][DROP_ACL_DENY]));

    // After the walk: the new set's decision for every frame
    probe_flows(walk_flows, probes);
    foreach (probes[i]) begin
      vfw_flow    fl = walk_flows[i / 2];
      vfw_sb_item e = item_of(probes[i]);
      if (lock_doomed(fl)) begin
        expect_item(probes[i], ACT_DROP, DROP_ACL_DENY, SRC_RULE, "doomed flow after the walk");
        if (e != null && (e.decision.generation != sweep.generation || !e.decision.rule_valid))
          env.fail($sformatf("doomed flow after the walk: %s denied without a rule of the new set",
                             probes[i].describe()));
      end else begin
        expect_item(probes[i], ACT_FORWARD, DROP_NONE, SRC_CONN, "kept flow after the walk");
        if (e != null && !e.host_seen)
          env.fail($sformatf("kept flow after the walk: %s not mirrored by the new rule",
                             probes[i].describe()));
      end
    end
    finish_traffic();
    check_events_done(doomed_flows.size(), DELETE_REVALIDATE);
    check_rule_pairs("walk lock wait", placed);
    check_occupancy("after the walk");
  endtask
endclass
