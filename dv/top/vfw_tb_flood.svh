// ============================================================================
// vfw_tb_flood.svh : floods against aging and a full table
// ============================================================================

// The sweeper model with its way counts kept apart from the connection
// list, so that a flood over a full table costs no scan per frame
class vfw_flood_model extends vfw_sweep_model;
  // IPv6 keys inserted, pruned once forgotten
  bit v6_keys[string];

  function new();
    super.new();
  endfunction

  virtual function void reset();
    super.reset();
    v6_keys.delete();
  endfunction

  function int v6_held();
    string gone[$];
    foreach (v6_keys[key]) if (!conns.exists(key)) gone.push_back(key);
    foreach (gone[i]) v6_keys.delete(gone[i]);
    return v6_keys.num();
  endfunction

  function int fast_held();
    return conns.num() + v6_held();
  endfunction

  function int fast_sure(int held);
    int open_ways = 0;
    foreach (open_create[key])
      if (conns.exists(key)) open_ways += conns[key].ipv6 ? 2 : 1;
    return held - open_ways;
  endfunction

  // The rules of the sweeper model, with the same counts
  virtual function bit insert_refused(vfw_frame f, vfw_tb_desc_t d, inout vfw_tb_decision_t r);
    int held = fast_held();
    int sure = fast_sure(held);
    int need = d.ipv6 ? 2 : 1;
    if (token_rate[d.zone] == 0) begin
      r = refused(r, DROP_ADMISSION);
      return 1;
    end
    if (bucket_open[d.zone]) offer(refused(r, DROP_ADMISSION));
    if (overflow == OVERFLOW_RANDOM) begin
      if (refusal_probability(sure) >= 1.0) begin
        r = refused(r, DROP_ADMISSION);
        return 1;
      end
      if (refusal_probability(held) > 0.0) begin
        offer(refused(r, DROP_ADMISSION));
        random_offered++;
      end
    end
    if (sure + need > conn_limit && overflow != OVERFLOW_EVICT) begin
      r = refused(r, DROP_TABLE_FULL);
      return 1;
    end
    if (held >= full_threshold || d.ipv6) offer(refused(r, DROP_TABLE_FULL));
    if (d.ipv6) begin
      bit upper;
      v6_keys[key_of(d, upper)] = 1;
    end
    return 0;
  endfunction
endclass

class vfw_flood_tests extends vfw_sweep_tests;
  // Event types create and delete, without deny
  localparam bit [31:0] EventsCreateDelete = 32'h6;
  // ACL lookups per cycle (interface section 12)
  localparam real       AclRate = 0.25;
  // Cycles after a port's last frame before its counters are read
  localparam int        SettleCycles = 600;
  // A flood frame is taken as created or refused once this many cycles
  // have passed since its first beat. Its 64-entry window is decided well
  // within that even at the slowest insert rate seen, one in 21 cycles
  // under evict.
  localparam int        ResolveAge = 4000;

  vfw_flood_model flood_model;
  bit             flood_on;
  bit             hits_on;

  static function bit owns(string name);
    return name inside {"aging_walk_flood", "flood_table"};
  endfunction

  function new(vfw_env env);
    super.new(env);
    flood_model  = new();
    sweep        = flood_model;
    env.model    = sweep;
    env.sb.model = sweep;
  endfunction

  task run(string name);
    env.test_name = name;
    if (!owns(name)) begin
      super.run(name);
      return;
    end
    start_monitor();
    sweep.walk_built = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "aging_walk_flood": aging_walk_flood();
      "flood_table":      flood_table();
      default:            ;
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // A random-tuple SYN on port 1, to a destination port in the range given
  function vfw_frame flood_syn(bit [15:0] dport_lo, bit [15:0] dport_hi);
    return tcp(1, $urandom(), $urandom(), 16'($urandom()),
               16'($urandom_range(int'(dport_lo), int'(dport_hi))), 8'h02, $urandom(), 0);
  endfunction

  // Port 1 floods back to back until flood_on falls
  task flood_until_stopped(bit [15:0] dport_lo, bit [15:0] dport_hi);
    while (flood_on) begin
      env.send(1, flood_syn(dport_lo, dport_hi));
      while (env.rx[1].queue.size() > 4) env.cycles(1);
    end
  endtask

  // Port 0 sends one shortest frame of each hit flow in turn, back to
  // back, until hits_on falls, so that every flow is refreshed every 32
  // frames
  task hits_until_stopped();
    int next = 0;
    while (hits_on) begin
      vfw_flow fl = flows[next];
      int      side = (fl.orig_port == 0) ? 0 : 1;
      env.send(0, fl.data(side, fl.min_length()));
      next = (next + 1) % flows.size();
      while (env.rx[0].queue.size() > 4) env.cycles(1);
    end
  endtask

  // Resolve the new flows of a port whose frames are old enough
  task resolve_aged(int port, ref int next_item, input longint older_than);
    while (next_item < env.sb.items[port].size() &&
           env.sb.items[port][next_item].frame.first_cycle < older_than) begin
      vfw_sb_item e = env.sb.items[port][next_item];
      sweep.resolve_create(frame_key(e.frame), e.frame, e.tx_seen || e.host_seen);
      next_item++;
    end
  endtask

  // Counters of one port, every index of the counter block
  task read_port_counters(int port, output longint counts[CntPerPort]);
    for (int k = 0; k < CntPerPort; k++) counts[k] = 0;
    for (int k = 1; k <= CntHostCut; k++) env.read_counter(port, k, counts[k]);
  endtask

  // ==========================================================================
  // Aging while a revalidating walk runs under a flood
  // ==========================================================================

  // A revalidating commit of the same rule set walks WALK_FLOWS idle UDP
  // connections, whose timeout is past the end of the test, while port 1
  // floods with random SYNs that rule 0 denies, so that the walk gets one
  // ACL lookup in 64. IDLE_FLOWS SYNs opened just before the commit time
  // out IDLE_TICKS ticks later, while the walk runs. Interface section 7.10
  // deletes each within one pass of 16,384 ticks after its timeout, plus
  // the time of the deletes ahead of it, with reason idle. A delete is
  // taken to need DeleteCycles at most, and every delete record before a
  // key's own counts as one ahead of it. At the 8-cycle tick a pass is
  // 131,072 cycles, so the idle keys are many enough that aging which
  // waited a walk step (some 370 cycles under the flood) for each delete
  // would overrun the bound, and the walk must outlast their deletes.
  localparam int DeleteCycles = 64;

  function longint idle_deadline(vfw_frame syn, int unsigned ticks, int ahead);
    return syn.first_cycle + aging_limit(ticks) + longint'(DeleteCycles) * ahead;
  endfunction

  task aging_walk_flood();
    bit               ok;
    int               walk_flows = plusarg_int("WALK_FLOWS", 400);
    int               idle_flows = plusarg_int("IDLE_FLOWS", 512);
    int unsigned      idle_ticks = plusarg_int("IDLE_TICKS", 2000);
    vfw_rule          rules[$];
    vfw_rule          deny = new();
    vfw_load_status_t st;
    vfw_frame         idle[$];
    string            keys[$];
    longint           deleted_at[$];
    int               ahead[$];
    longint           commit_cycle, flood_start, walk_end = -1, settled;
    longint           denied[2];
    longint           first_delete = -1, last_delete = -1;
    longint           worst_excess = 0;
    int               late = 0, missing = 0, found_count = 0;
    bit [31:0]        word;

    stateful_setup(ok);
    if (!ok) return;
    set_tick(8);
    set_all_timeouts(TimeoutMax);
    // Deny records of the flood would fill the event buffer and crowd out
    // the delete records that this test times
    env.write(RegEventMask, EventsCreateDelete);
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd8192;
    deny.dport_hi    = 16'd65535;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    open_many(walk_flows);
    set_policy(OVERFLOW_REFUSE, 1);

    // Shadow build of the same set, before the flood holds the ACL
    loader.begin_build(1, ok);
    foreach (rules[i]) if (ok) loader.add(loader.free_slot(), rules[i], ok);
    if (!ok) return;

    // Idle population: one SYN per tuple, left in syn_sent
    set_timeout(TIMEOUT_SYN, idle_ticks);
    begin
      int from = env.sb.items[0].size();
      for (int i = 0; i < idle_flows; i++) begin
        vfw_frame f = tcp(0, {8'd10, 8'd60, 16'(i)}, 32'h0a3d_0001, 16'(30000 + i), 16'd80,
                          8'h02, $urandom(), 0);
        f.min_period = 8;
        env.send(0, f);
        idle.push_back(f);
      end
      env.drain(120);
      resolve_since(0, from);
    end
    foreach (idle[i]) begin
      keys.push_back(frame_key(idle[i]));
      deleted_at.push_back(-1);
      ahead.push_back(0);
      if (!sweep.conns.exists(keys[i]))
        env.fail($sformatf("idle SYN %0d did not open its connection", i));
    end

    // Commit, then flood as soon as the flip is done
    loader.shadow_to_model();
    env.model.revalidate_all(!env.model.generation);
    env.model.commit_open = 1;
    env.cycles(loader.tag_window);
    loader.command(LOAD_COMMIT, st);
    commit_cycle = env.cif.cycle;
    if (st.result != LOAD_OK) env.fail($sformatf("COMMIT: LOAD_STATUS result %0d", st.result));
    env.model.generation = !env.model.generation;
    env.model.commits_made++;
    loader.commits_seen++;
    loader.build_open = 0;
    env.model.commit_open = 0;
    if (!st.draining) env.fail("the walk ended before the flood began");
    if (idle[0].first_cycle + longint'(idle_ticks) * sweep.tick_divider < commit_cycle)
      env.fail("the first idle key timed out before the commit");
    env.model.busy_port[1] = 1;
    env.read_counter(1, DROP_ACL_DENY, denied[0]);
    flood_on = 1;
    fork
      flood_until_stopped(16'd8192, 16'd65535);
    join_none
    while (env.rx[1].sent == 0) env.cycles(1);
    flood_start = env.cif.cycle;

    // Each idle key's delete record, until every one has come or passed
    // its bound; LOAD_STATUS shows when the walk ends
    forever begin
      bit all_settled = 1;
      int records = sweep.deleted.size();
      foreach (keys[i]) if (deleted_at[i] < 0) begin
        foreach (sweep.deleted[k])
          if (sweep.deleted[k].key == keys[i] && sweep.deleted[k].cycle > idle[i].first_cycle) begin
            deleted_at[i] = sweep.deleted[k].cycle;
            ahead[i] = k;
            if (sweep.deleted[k].reason != DELETE_IDLE)
              env.fail($sformatf("idle key %0d deleted with reason %s", i,
                                 sweep.deleted[k].reason.name()));
          end
        if (deleted_at[i] < 0 && env.cif.cycle <= idle_deadline(idle[i], idle_ticks, records))
          all_settled = 0;
      end
      if (walk_end < 0) begin
        env.read(RegLoadStatus, word);
        if (!word[3]) walk_end = env.cif.cycle;
      end
      if (all_settled) break;
      env.cycles(256);
    end
    settled = env.cif.cycle;
    env.read_counter(1, DROP_ACL_DENY, denied[1]);
    flood_on = 0;

    foreach (keys[i]) begin
      longint bound;
      if (deleted_at[i] < 0) begin
        missing++;
        if (missing <= 10)
          env.fail($sformatf("idle key %0d not deleted within %0d cycles of its SYN (timeout %0d ticks, pass %0d ticks, tick %0d cycles, %0d deletes before)",
                             i, idle_deadline(idle[i], idle_ticks, sweep.deleted.size()) -
                             idle[i].first_cycle, idle_ticks, PassTicks, sweep.tick_divider,
                             sweep.deleted.size()));
        continue;
      end
      found_count++;
      bound = idle_deadline(idle[i], idle_ticks, ahead[i]);
      if (found_count == 1 || deleted_at[i] - bound > worst_excess)
        worst_excess = deleted_at[i] - bound;
      if (deleted_at[i] > bound) begin
        late++;
        if (late <= 10)
          env.fail($sformatf("idle key %0d deleted %0d cycles after its SYN, bound %0d with %0d deletes ahead",
                             i, deleted_at[i] - idle[i].first_cycle,
                             bound - idle[i].first_cycle, ahead[i]));
      end
      if (first_delete < 0 || deleted_at[i] < first_delete) first_delete = deleted_at[i];
      if (deleted_at[i] > last_delete) last_delete = deleted_at[i];
    end
    if (late + missing > 0)
      env.fail($sformatf("%0d idle keys deleted late and %0d not deleted", late, missing));
    $display("AGING: %0d idle keys, timeout %0d ticks of %0d cycles, pass %0d ticks, %0d cycles a delete ahead: %0d deleted, %0d late, %0d not deleted",
             idle_flows, idle_ticks, sweep.tick_divider, PassTicks, DeleteCycles, found_count,
             late, missing);
    if (found_count > 0)
      $display("AGING: idle deletes from %0d to %0d cycles after the commit, %0.1f cycles apart, the latest %0d cycles from its bound (negative is early), walk %s",
               first_delete - commit_cycle, last_delete - commit_cycle,
               found_count > 1 ? real'(last_delete - first_delete) / real'(found_count - 1) : 0.0,
               worst_excess,
               walk_end < 0 ? "still running" :
                              $sformatf("ended %0d cycles after the commit", walk_end - commit_cycle));
    $display("FLOOD: %0d SYNs looked up and denied in %0d cycles of flood, %0.4f per cycle",
             denied[1] - denied[0], settled - flood_start,
             real'(denied[1] - denied[0]) / real'(settled - flood_start));
    // The test shows aging during a walk only when the walk outlasted it
    if (walk_end >= 0 && walk_end < last_delete)
      env.fail($sformatf("the walk ended %0d cycles after the commit, before the last idle delete",
                         walk_end - commit_cycle));

    // The walk ends once the flood has stopped
    loader.poll(st, 1);
    env.model.walk_done();
    begin
      int old = !env.model.generation;
      foreach (loader.member[old][s]) loader.member[old][s] = 0;
    end
    env.drain();

    // Every idle key is gone: a segment of it finds no connection
    foreach (idle[i]) begin
      vfw_frame f = tcp(0, {8'd10, 8'd60, 16'(i)}, 32'h0a3d_0001, 16'(30000 + i), 16'd80,
                        8'h10, 1, 1);
      f.min_period = 8;
      env.send(0, f);
    end
    env.drain();
    for (int i = 0; i < idle_flows; i++) begin
      vfw_sb_item e = env.sb.items[0][env.sb.items[0].size() - idle_flows + i];
      if (deleted_at[i] >= 0 && !(e.decision.action == ACT_DROP &&
                                  e.decision.reason == DROP_TCP_NO_CONN))
        env.fail($sformatf("ACK of aged key %0d: the model decides %s %s", i,
                           e.decision.action.name(), e.decision.reason.name()));
    end
    finish_traffic();
    check_occupancy("after the walk");
  endtask

  // ==========================================================================
  // SYN flood over a full table under each overflow policy
  // ==========================================================================

  // Port 1 floods with random-tuple SYNs that the rule set allows, three
  // times the table size in all, while port 0 carries hits of 32 flows back
  // to back. The flood runs in two phases with a pause of SettleCycles on
  // port 1 between them, so that the counters are read with no frame of
  // port 1 in flight. The first phase, twice the table size, fills the
  // table. The second, once the table size, is the measured window, and
  // must begin with OCCUPANCY at 15/16 of the ways or more. In it the ACL
  // lookups are the SYNs whose outcome follows an ACL answer (forwarded, or
  // dropped as table_full, admission or acl_deny), counted over the cycles
  // from its first SYN's first beat to its last one's, as top-syn-flood
  // counts them. Every SYN must be forwarded or counted against exactly one
  // drop reason, and only classifier_busy and the policy's refusals may
  // occur.
  task flood_table();
    bit            ok;
    string         policy = "refuse";
    vfw_overflow_e code;
    int            table_ways = sweep.conn_limit;
    int            phase_syns[2] = '{table_ways * 2, table_ways};
    int            resolved[Ports];
    int            hit_from;
    vfw_frame      phase_first[2], phase_last[2];
    int            forwarded[2];
    longint        start_counts[CntPerPort], end_counts[CntPerPort];
    longint        hits_before[CntPerPort], hits_after[CntPerPort];
    bit [31:0]     occupancy[2];
    bit            allowed[int];
    int            looked_up[3] = '{DROP_ACL_DENY, DROP_TABLE_FULL, DROP_ADMISSION};
    void'($value$plusargs("POLICY=%s", policy));
    env.test_name = {"flood_table_", policy};
    case (policy)
      "refuse": code = OVERFLOW_REFUSE;
      "evict":  code = OVERFLOW_EVICT;
      "random": code = OVERFLOW_RANDOM;
      default: begin
        env.fail({"no overflow policy ", policy});
        return;
      end
    endcase
    allowed[DROP_CLASSIFIER_BUSY] = 1;
    allowed[DROP_TABLE_FULL] = 1;
    if (code == OVERFLOW_RANDOM) allowed[DROP_ADMISSION] = 1;

    hit_setup(ok);
    if (!ok) return;
    check_capacity();
    resolve_all();
    set_tick(64);
    set_all_timeouts(TimeoutMax);
    if (code == OVERFLOW_EVICT) set_evict_idle(8);
    set_policy(code);
    // Records of every insert and eviction would overrun the event buffer,
    // and a delete whose create was dropped is not a fault
    env.write(RegEventMask, 32'h0);
    env.model.busy_port[1] = 1;
    foreach (resolved[p]) resolved[p] = env.sb.items[p].size();
    hit_from = env.sb.items[0].size();
    read_port_counters(0, hits_before);

    hits_on = 1;
    fork
      hits_until_stopped();
    join_none

    for (int phase = 0; phase < 2; phase++) begin
      int from = env.sb.items[1].size();
      read_port_counters(1, start_counts);
      for (int i = 0; i < phase_syns[phase]; i++) begin
        vfw_frame f = flood_syn(16'd1, 16'd65535);
        env.send(1, f);
        if (i == 0) phase_first[phase] = f;
        phase_last[phase] = f;
        while (env.rx[1].queue.size() > 4) env.cycles(1);
        if (i % 256 == 255) resolve_aged(1, resolved[1], env.cif.cycle - ResolveAge);
      end
      while (!env.rx[1].idle()) env.cycles(1);
      env.cycles(SettleCycles);
      read_port_counters(1, end_counts);
      env.read(SweepRegOccupancy, occupancy[phase]);
      resolve_aged(1, resolved[1], env.cif.cycle - SettleCycles + 1);

      // Every SYN forwarded or counted once, and only the allowed reasons
      forwarded[phase] = 0;
      for (int i = from; i < env.sb.items[1].size(); i++)
        if (env.sb.items[1][i].tx_seen) forwarded[phase]++;
      begin
        longint dropped = 0;
        longint lookups;
        longint span = phase_last[phase].first_cycle - phase_first[phase].first_cycle;
        real    rate;
        for (int k = 1; k <= DROP_ZONE_DEFAULT; k++) begin
          longint      delta = end_counts[k] - start_counts[k];
          vfw_reason_e reason = vfw_reason_e'(k);
          dropped += delta;
          if (delta != 0 && !allowed.exists(k))
            env.fail($sformatf("phase %0d: %0d SYNs dropped as %s under %s", phase, delta,
                               reason.name(), policy));
          if (delta != 0)
            $display("TABLE: %s phase %0d: %0d SYNs dropped as %s", policy, phase, delta,
                     reason.name());
        end
        // A frame refused for a full window is not received (section 3.1)
        if (end_counts[CntRxFrames] - start_counts[CntRxFrames] +
            end_counts[DROP_WINDOW_FULL] - start_counts[DROP_WINDOW_FULL] != phase_syns[phase])
          env.fail($sformatf("phase %0d: rx_frames rose by %0d and window_full by %0d for %0d SYNs",
                             phase, end_counts[CntRxFrames] - start_counts[CntRxFrames],
                             end_counts[DROP_WINDOW_FULL] - start_counts[DROP_WINDOW_FULL],
                             phase_syns[phase]));
        if (end_counts[CntTxFrames] - start_counts[CntTxFrames] != forwarded[phase])
          env.fail($sformatf("phase %0d: tx_frames rose by %0d, %0d SYNs left on TX", phase,
                             end_counts[CntTxFrames] - start_counts[CntTxFrames], forwarded[phase]));
        if (dropped + forwarded[phase] != phase_syns[phase])
          env.fail($sformatf("phase %0d: %0d forwarded and %0d counted drops for %0d SYNs",
                             phase, forwarded[phase], dropped, phase_syns[phase]));
        // Outcomes that follow an ACL answer. An allow-all set denies none.
        lookups = forwarded[phase];
        foreach (looked_up[k]) lookups += end_counts[looked_up[k]] - start_counts[looked_up[k]];
        rate = real'(lookups) / real'(span);
        $display("TABLE: %s phase %0d: %0d SYNs in %0d cycles, %0d forwarded, %0d looked up, OCCUPANCY %0d of %0d after",
                 policy, phase, phase_syns[phase], span, forwarded[phase], lookups, occupancy[phase][15:0],
                 table_ways);
        if (phase == 1) begin
          $display("FLOOD: %s over a full table: %0.4f ACL lookups per cycle, %0.2f million per second, target %0.4f",
                   policy, rate, rate * 575.0, AclRate);
          if (rate < AclRate)
            env.fail($sformatf("%s: %0.4f ACL lookups per cycle over a full table, target %0.4f",
                               policy, rate, AclRate));
          if (code == OVERFLOW_REFUSE && end_counts[DROP_TABLE_FULL] == start_counts[DROP_TABLE_FULL])
            env.fail("refuse: no SYN refused as table_full over a full table");
          if (code == OVERFLOW_RANDOM && end_counts[DROP_ADMISSION] == start_counts[DROP_ADMISSION])
            env.fail("random: no SYN refused as admission over a full table");
          if (code == OVERFLOW_EVICT && forwarded[phase] == 0)
            env.fail("evict: no SYN admitted over a full table, so nothing was evicted");
        end
      end
      if (phase == 0 && occupancy[0][15:0] < table_ways * 15 / 16)
        env.fail($sformatf("OCCUPANCY %0d of %0d after the fill, so the window does not see a full table",
                           occupancy[0][15:0], table_ways));
    end
    hits_on = 0;
    env.drain();
    read_port_counters(0, hits_after);

    // Port 0: every hit left, in order, within the hit latency
    begin
      int     count = 0;
      longint worst = 0;
      longint previous = -1;
      for (int i = hit_from; i < env.sb.items[0].size(); i++) begin
        vfw_sb_item e = env.sb.items[0][i];
        if (!e.tx_seen) begin
          env.fail($sformatf("port 0 lost %s during the flood", e.frame.describe()));
          continue;
        end
        if (e.tx_cycle <= previous)
          env.fail($sformatf("port 0 %s left out of order", e.frame.describe()));
        previous = e.tx_cycle;
        if (e.tx_cycle - e.frame.first_cycle > worst) worst = e.tx_cycle - e.frame.first_cycle;
        count++;
      end
      $display("LATENCY: %s flood, port 0 hits %0d of %0d left, max %0d cycles", policy, count,
               env.sb.items[0].size() - hit_from, worst);
      if (worst > 64) env.fail($sformatf("worst hit latency %0d cycles, limit 64", worst));
      for (int k = 1; k <= DROP_ZONE_DEFAULT; k++) begin
        vfw_reason_e reason = vfw_reason_e'(k);
        if (hits_after[k] != hits_before[k])
          env.fail($sformatf("port 0 counted %0d drops as %s", hits_after[k] - hits_before[k],
                             reason.name()));
      end
    end

    resolve_all();
    finish_traffic();
    // Evictions are not seen with the events off, so the model cannot
    // follow the table's content under evict
    if (code == OVERFLOW_EVICT) begin
      bit [31:0] word;
      env.read(SweepRegOccupancy, word);
      $display("OCCUPANCY: evict, %0d of %0d ways after the flood", word[15:0], table_ways);
      if (word[15:0] > table_ways)
        env.fail($sformatf("OCCUPANCY %0d above the %0d ways", word[15:0], table_ways));
    end else check_occupancy({"after the ", policy, " flood"});
  endtask
endclass
