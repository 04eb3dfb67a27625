// ============================================================================
// vfw_tb_sweep.svh : aging, admission, overflow, commit walk and flush tests
// ============================================================================

class vfw_sweep_tests extends vfw_lookup_tests;
  // Register addresses (register chapter, sections 2, 3.10 and 4.6)
  localparam bit [15:0] SweepRegConfigSlots     = 16'h0008;
  localparam bit [15:0] SweepRegTickDivider     = 16'h0030;
  localparam bit [15:0] SweepRegOccupancy       = 16'h0034;
  localparam bit [15:0] SweepRegTimeoutBase     = 16'h0340;
  localparam bit [15:0] SweepRegEvictIdle       = 16'h0360;
  localparam bit [15:0] SweepRegRandomThreshold = 16'h0364;
  localparam bit [15:0] SweepRegTokenRateBase   = 16'h0380;
  localparam bit [15:0] SweepRegTokenBurstBase  = 16'h03C0;
  localparam bit [15:0] SweepRegEventDrops      = 16'h0504;
  localparam bit [15:0] SweepRegRetiredPackets  = 16'h3FF0;
  localparam bit [15:0] SweepRegRetiredBytes    = 16'h3FF8;
  localparam bit [15:0] SweepRegRuleCounterBase = 16'h4000;

  // Largest timeout the sweep schedule allows (interface section 7.10)
  localparam int unsigned TimeoutMax = 49151;
  // Ticks of one sweeper pass at most
  localparam int unsigned PassTicks  = 16384;
  // An IPv4 insert may find both of its buckets full once that many ways
  // are in use. The specification gives no lower occupancy for it.
  localparam int BothBucketsWays = 8;
  // ACL lookups left to a flood while the walk runs: 63 of every 64 slots
  // of one every four cycles (interface section 8.2)
  localparam real WalkFloodRate = 0.25 * 63.0 / 64.0;

  vfw_sweep_model sweep;
  bit             monitor_on;

  static function bit owns(string name);
    return name inside {"token_bucket", "overflow", "aging_states", "aging_refresh",
                        "commit_revalidate",
                        "commit_retired", "commit_flood", "flush_events", "reset_walk",
                        "flow_cases"};
  endfunction

  function new(vfw_env env);
    super.new(env);
    sweep        = new();
    env.model    = sweep;
    env.sb.model = sweep;
  endfunction

  task run(string name);
    env.test_name = name;
    if (name == "flow_cases") begin
      super.run(name);
      return;
    end
    start_monitor();
    sweep.walk_built = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "token_bucket":      token_bucket();
      "overflow":          overflow();
      "aging_states":      aging_states();
      "aging_refresh":     aging_refresh();
      "commit_revalidate": commit_revalidate();
      "commit_retired":    commit_retired();
      "commit_flood":      commit_flood();
      "flush_events":      flush_events();
      "reset_walk":        reset_walk();
      default: begin
        super.run(name);
        return;
      end
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Event port monitor: every delete record goes to the model
  // ==========================================================================

  task start_monitor();
    if (monitor_on) return;
    monitor_on = 1;
    fork
      event_monitor();
    join_none
  endtask

  task event_monitor();
    vfw_tb_event_t record;
    int            beat = 0;
    forever begin
      @(posedge env.cif.clk);
      if (!env.events.enabled) begin
        beat = 0;
        continue;
      end
      if (!(env.events.vif.tvalid === 1'b1 && env.events.vif.tready === 1'b1)) continue;
      if (beat == 0) record.cycle = env.cif.cycle;
      if (beat < 6) record.word[beat] = env.events.vif.tdata[63:0];
      beat++;
      if (env.events.vif.tlast === 1'b1) begin
        if (beat == 6) sweep.event_seen(record);
        beat = 0;
      end
    end
  endtask

  function void collect_failures();
    env.errors += sweep.failures;
    sweep.failures = 0;
  endfunction

  // ==========================================================================
  // Registers of the sweeper and admission, written to the engine and model
  // ==========================================================================

  // A write applies to flows offered from the third cycle after it
  task settle_write(bit [15:0] addr, bit [31:0] data);
    env.write(addr, data);
    env.cycles(4);
  endtask

  task set_tick(int unsigned cycles);
    settle_write(SweepRegTickDivider, cycles);
    sweep.tick_divider = cycles;
  endtask

  task set_timeout(vfw_tb_timeout_e s, int unsigned ticks);
    settle_write(SweepRegTimeoutBase + 16'(4 * int'(s)), ticks);
    sweep.timeout[s] = ticks;
  endtask

  task set_all_timeouts(int unsigned ticks);
    for (int s = 0; s < 8; s++) set_timeout(vfw_tb_timeout_e'(s), ticks);
  endtask

  task set_evict_idle(int unsigned ticks);
    settle_write(SweepRegEvictIdle, ticks);
    sweep.evict_idle = ticks;
  endtask

  task set_threshold(int unsigned ways);
    settle_write(SweepRegRandomThreshold, ways);
    sweep.random_threshold = ways;
  endtask

  task set_bucket(int zone, int unsigned rate, int unsigned burst);
    settle_write(SweepRegTokenBurstBase + 16'(4 * zone), burst);
    settle_write(SweepRegTokenRateBase + 16'(4 * zone), rate);
    sweep.token_rate[zone] = rate;
  endtask

  task set_policy(vfw_overflow_e policy, bit revalidate = 0);
    env.set_ctrl(0, revalidate, policy);
    env.cycles(4);
  endtask

  // The build's table size must be the model's
  task check_capacity();
    bit [31:0] word;
    env.read(SweepRegConfigSlots, word);
    if (word != sweep.conn_limit)
      env.fail($sformatf("CONFIG_SLOTS %0d, the model takes %0d", word, sweep.conn_limit));
  endtask

  task read_word64(bit [15:0] addr, output longint value);
    bit [31:0] low, high;
    env.read(addr, low);
    env.read(addr + 16'd4, high);
    value = {high, low};
  endtask

  task read_occupancy(output int ways);
    bit [31:0] word;
    env.read(SweepRegOccupancy, word);
    ways = word[15:0];
  endtask

  // ==========================================================================
  // Flows
  // ==========================================================================

  function string frame_key(vfw_frame f);
    bit           upper;
    vfw_tb_desc_t d = sweep.parse(f);
    return sweep.key_of(d, upper);
  endfunction

  // A UDP flow of a random tuple that the model does not hold
  function vfw_frame new_udp(int port, bit [127:0] src = 0, bit [127:0] dst = 0);
    for (int tries = 0; tries < 100; tries++) begin
      vfw_packet pkt = new();
      vfw_frame  f;
      pkt.protocol  = ProtoUdp;
      pkt.src_addr  = (src != 0) ? src : {96'h0, 8'd10, 8'(100 + port), 16'($urandom())};
      pkt.dst_addr  = (dst != 0) ? dst : {96'h0, 8'd10, 8'd200, 16'($urandom())};
      pkt.src_port  = 16'($urandom_range(1024, 65535));
      pkt.dst_port  = 16'($urandom_range(1, 1023));
      pkt.frame_len = 60;
      f = pkt.build(port);
      if (!sweep.conns.exists(frame_key(f))) return f;
    end
    return null;
  endfunction

  // A frame of the given connection's originator again
  function vfw_frame again(vfw_frame f);
    vfw_frame other = f.copy();
    other.min_period = 0;
    return other;
  endfunction

  // New flows whose insert the model left open exist when their frame left
  task resolve_since(int port, int from);
    for (int i = from; i < env.sb.items[port].size(); i++) begin
      vfw_sb_item e = env.sb.items[port][i];
      sweep.resolve_create(frame_key(e.frame), e.frame, e.tx_seen || e.host_seen);
    end
  endtask

  task resolve_all();
    for (int p = 0; p < Ports; p++) resolve_since(p, 0);
  endtask

  function bit left(vfw_frame f);
    foreach (env.sb.items[f.port][i])
      if (env.sb.items[f.port][i].frame == f)
        return env.sb.items[f.port][i].tx_seen || env.sb.items[f.port][i].host_seen;
    return 0;
  endfunction

  function vfw_sb_item item_of(vfw_frame f);
    foreach (env.sb.items[f.port][i]) if (env.sb.items[f.port][i].frame == f)
      return env.sb.items[f.port][i];
    return null;
  endfunction

  // Wait for the delete event of a key made after a cycle
  task wait_deleted(string key, longint since, longint limit, output bit found,
                    output vfw_tb_delete_t record);
    longint start = env.cif.cycle;
    found = 0;
    while (!found && env.cif.cycle - start < limit) begin
      foreach (sweep.deleted[i])
        if (sweep.deleted[i].key == key && sweep.deleted[i].cycle >= since) begin
          found  = 1;
          record = sweep.deleted[i];
        end
      if (!found) env.cycles(16);
    end
  endtask

  function int deletes_of(string key, longint since, longint until_cycle);
    int count = 0;
    foreach (sweep.deleted[i])
      if (sweep.deleted[i].key == key && sweep.deleted[i].cycle >= since &&
          sweep.deleted[i].cycle < until_cycle) count++;
    return count;
  endfunction

  // Cycles within which a connection idle since a cycle must be deleted:
  // its timeout, one pass and a tick of rounding either side
  function longint aging_limit(int unsigned timeout_ticks);
    return longint'(timeout_ticks + PassTicks + 2) * sweep.tick_divider + 2000;
  endfunction

  // Wait until no held connection can be aged within the next margin cycles.
  // An idle delete lowers OCCUPANCY a few cycles before its event reaches the
  // model, so a count taken while aging runs can differ by the deletes in
  // flight.
  task settle_aging(longint margin);
    longint start = env.cif.cycle;
    longint limit = 0;
    foreach (sweep.conns[key]) begin
      longint own = aging_limit(sweep.timeout[sweep.timeout_of(sweep.conns[key])]);
      if (own > limit) limit = own;
    end
    forever begin
      int due = 0;
      foreach (sweep.conns[key]) if (sweep.may_have_aged(key, env.cif.cycle + margin)) due++;
      if (due == 0) return;
      if (env.cif.cycle - start > limit) begin
        env.fail($sformatf("%0d connections past their timeouts not aged within %0d cycles", due,
                           limit));
        return;
      end
      env.cycles(16);
    end
  endtask

  // ==========================================================================
  // Token buckets (interface section 7.11)
  // ==========================================================================

  // New UDP flows offered faster than their zone's rate. Zone 1 (port 0)
  // runs two rates, zone 2 (port 1) has rate 0. Starting from a full bucket
  // the flows admitted up to a flow offered s cycles after the first must
  // lie within one rate's worth of burst + rate x s / divider, because the
  // tick phase and the lookup delay are not seen at the ports.
  task token_bucket();
    bit ok;
    int unsigned divider = 64;
    int          rates[2]   = '{1, 3};
    int          bursts[2]  = '{4, 8};
    int          periods[2] = '{16, 8};
    stateful_setup(ok);
    if (!ok) return;
    env.set_zone_defaults(0, 4'd1, 4'd1);
    env.set_zone_defaults(1, 4'd2, 4'd2);
    set_tick(divider);
    set_bucket(2, 0, 4);

    for (int phase = 0; phase < 2; phase++) begin
      vfw_frame flows[$];
      int       admitted = 0;
      int       from = env.sb.items[0].size();
      set_bucket(1, rates[phase], bursts[phase]);
      // Let the bucket cap at its new burst and fill
      env.cycles(int'(divider) * (bursts[phase] + 4));
      sweep.bucket_open[1] = 1;
      for (int i = 0; i < 200; i++) begin
        vfw_frame f = new_udp(0);
        f.min_period = periods[phase];
        env.send(0, f);
        flows.push_back(f);
      end
      for (int i = 0; i < 20; i++) begin
        vfw_frame f = new_udp(1);
        f.min_period = 40;
        env.send(1, f);
      end
      env.drain();
      sweep.bucket_open[1] = 0;
      resolve_since(0, from);
      foreach (flows[i]) begin
        longint span = flows[i].first_cycle - flows[0].first_cycle;
        longint low  = bursts[phase] + rates[phase] * (span / divider) - rates[phase];
        longint high = bursts[phase] + rates[phase] * (span / divider + 1) + rates[phase];
        if (left(flows[i])) admitted++;
        if (admitted > high || admitted < low && admitted < i + 1)
          env.fail($sformatf("rate %0d burst %0d: %0d of the first %0d flows admitted over %0d cycles, expected %0d to %0d",
                             rates[phase], bursts[phase], admitted, i + 1, span, low, high));
      end
      $display("TOKEN: rate %0d burst %0d divider %0d: %0d of %0d flows admitted in %0d cycles",
               rates[phase], bursts[phase], divider, admitted, flows.size(),
               flows[flows.size() - 1].first_cycle - flows[0].first_cycle);
    end
    finish_traffic();
    settle_aging(256);
    check_occupancy("after the token buckets");
  endtask

  // ==========================================================================
  // Full table under each overflow policy (interface sections 7.10, 7.11)
  // ==========================================================================

  // Batches of new UDP flows from port 0, each batch settled before the next
  // so that the model's occupancy is exact when a batch starts
  task offer_batch(int count, int period, output int admitted, output int sure_before);
    int       from = env.sb.items[0].size();
    vfw_frame batch[$];
    sure_before = sweep.ways_sure();
    for (int i = 0; i < count; i++) begin
      vfw_frame f = new_udp(0);
      f.min_period = period;
      env.send(0, f);
      batch.push_back(f);
    end
    env.drain(120);
    resolve_since(0, from);
    admitted = 0;
    foreach (batch[i]) if (left(batch[i])) admitted++;
  endtask

  task overflow();
    bit    ok;
    string policy = "refuse";
    void'($value$plusargs("POLICY=%s", policy));
    env.test_name = {"overflow_", policy};
    stateful_setup(ok);
    if (!ok) return;
    check_capacity();
    set_tick(64);
    set_all_timeouts(TimeoutMax);
    case (policy)
      "refuse": overflow_refuse();
      "evict":  overflow_evict();
      "random": overflow_random();
      default:  env.fail({"no overflow policy ", policy});
    endcase
    finish_traffic();
    check_occupancy({"after the ", policy, " phase"});
  endtask

  task fill_table(int flows, output int refused);
    longint count_start, count_end;
    refused = 0;
    env.read_counter(0, DROP_TABLE_FULL, count_start);
    for (int sent = 0; sent < flows; sent += 16) begin
      int     admitted, sure;
      longint now;
      offer_batch(16, 8, admitted, sure);
      if (refused == 0) begin
        env.read_counter(0, DROP_TABLE_FULL, now);
        if (now != count_start) begin
          $display("TABLE: first insert refused in a batch offered at %0d ways", sure);
          refused = 1;
        end
      end
    end
    env.read_counter(0, DROP_TABLE_FULL, count_end);
    refused = int'(count_end - count_start);
  endtask

  // Refuse: inserts past full buckets are refused, nothing is deleted, and
  // the connections in the table keep forwarding
  task overflow_refuse();
    int refused;
    int ways;
    set_policy(OVERFLOW_REFUSE);
    fill_table(sweep.conn_limit * 3 / 2, refused);
    read_occupancy(ways);
    $display("TABLE: refuse, %0d ways of %0d in use, %0d inserts refused as table_full", ways,
             sweep.conn_limit, refused);
    if (refused == 0) env.fail("no insert was refused past the table size");
    hits_on_held(64);
    if (sweep.deleted.size() != 0)
      env.fail($sformatf("%0d delete events under the refuse policy", sweep.deleted.size()));
  endtask

  // A frame of each of some held connections, which must hit
  task hits_on_held(int count);
    string keys[$];
    foreach (env.sb.items[0][i]) begin
      vfw_sb_item e = env.sb.items[0][i];
      string      key;
      if (keys.size() >= count || !e.tx_seen || e.decision.source == SRC_CONN) continue;
      key = frame_key(e.frame);
      if (!sweep.conns.exists(key) || e.frame.label == "hit") continue;
      keys.push_back(key);
      begin
        vfw_frame f = again(e.frame);
        f.label      = "hit";
        f.min_period = 8;
        env.send(0, f);
      end
    end
    env.drain(120);
    for (int i = env.sb.items[0].size() - keys.size(); i < env.sb.items[0].size(); i++)
      if (!env.sb.items[0][i].tx_seen)
        env.fail($sformatf("%s of a held connection did not leave",
                           env.sb.items[0][i].frame.describe()));
  endtask

  // Evict: after the fill, every connection is idle past EVICT_IDLE except
  // a hot set refreshed within it. New flows then evict idle connections
  // only, and never one of the hot set.
  task overflow_evict();
    int       refused;
    int       evicted = 0;
    int       admitted_total = 0;
    int       ways;
    vfw_frame hot[$];
    set_policy(OVERFLOW_REFUSE);
    set_evict_idle(8);
    fill_table(sweep.conn_limit * 3 / 2, refused);
    foreach (env.sb.items[0][i])
      if (hot.size() < 8 && env.sb.items[0][i].tx_seen) hot.push_back(env.sb.items[0][i].frame);
    set_policy(OVERFLOW_EVICT);
    for (int batch = 0; batch < 60; batch++) begin
      int admitted, sure;
      foreach (hot[i]) begin
        vfw_frame f = again(hot[i]);
        f.min_period = 4;
        env.send(0, f);
      end
      offer_batch(8, 8, admitted, sure);
      admitted_total += admitted;
    end
    evicted = sweep.deletes_by_reason[DELETE_EVICT];
    read_occupancy(ways);
    $display("TABLE: evict, %0d ways of %0d in use, %0d new flows admitted, %0d evictions",
             ways, sweep.conn_limit, admitted_total, evicted);
    // A test that evicted nothing has not exercised the policy
    if (evicted == 0) env.fail("no connection was evicted past the table size");
    // Every flow here is IPv4 and nothing else deletes, so each eviction
    // frees one way of its insert's buckets, which the insert's retry or a
    // later insert must take (interface section 7.10)
    if (admitted_total < evicted)
      env.fail($sformatf("%0d new flows admitted against %0d evictions", admitted_total, evicted));
    foreach (hot[i]) if (!sweep.conns.exists(frame_key(hot[i])))
      env.fail($sformatf("hot connection %s was deleted", hot[i].describe()));
  endtask

  // Random: with the threshold at half the table, refusals as admission
  // must follow the linear rise from the threshold to the full table
  task overflow_random();
    int  threshold = sweep.conn_limit / 2;
    real expected_low = 0.0, expected_high = 0.0, variance = 0.0;
    int  refusals = 0;
    int  offered_above = 0;
    int  ways;
    set_threshold(threshold);
    set_policy(OVERFLOW_RANDOM);
    for (int batch = 0; batch < (sweep.conn_limit * 2) / 16; batch++) begin
      int     admitted, sure;
      longint count_start, count_end;
      real    p_low, p_high;
      env.read_counter(0, DROP_ADMISSION, count_start);
      offer_batch(16, 8, admitted, sure);
      env.read_counter(0, DROP_ADMISSION, count_end);
      p_low  = sweep.refusal_probability(sure);
      p_high = sweep.refusal_probability(sure + 16);
      if (p_high == 0.0 && count_end != count_start)
        env.fail($sformatf("%0d random refusals at occupancy %0d, threshold %0d", count_end - count_start,
                           sure, threshold));
      if (p_high > 0.0) offered_above += 16;
      expected_low  += 16.0 * p_low;
      expected_high += 16.0 * p_high;
      variance      += 16.0 * p_high * (1.0 - p_low);
      refusals      += int'(count_end - count_start);
      if (sure >= sweep.conn_limit - 32) break;
    end
    read_occupancy(ways);
    $display("TABLE: random, threshold %0d, %0d ways of %0d, %0d refused as admission of %0d offered above the threshold, expected %0.1f to %0.1f",
             threshold, ways, sweep.conn_limit, refusals, offered_above, expected_low,
             expected_high);
    if (real'(refusals) < expected_low - 5.0 * $sqrt(variance) ||
        real'(refusals) > expected_high + 5.0 * $sqrt(variance))
      env.fail($sformatf("%0d random refusals, expected %0.1f to %0.1f within 5 sigma (%0.1f)",
                         refusals, expected_low, expected_high, $sqrt(variance)));

    // With the threshold at the table size no flow is refused at random
    begin
      longint count_start, count_end;
      int     admitted, sure;
      set_threshold(sweep.conn_limit);
      env.read_counter(0, DROP_ADMISSION, count_start);
      for (int batch = 0; batch < 8; batch++) offer_batch(16, 8, admitted, sure);
      env.read_counter(0, DROP_ADMISSION, count_end);
      if (count_end != count_start)
        env.fail($sformatf("%0d random refusals with the threshold at the table size",
                           count_end - count_start));
    end
  endtask

  // ==========================================================================
  // Aging of every state (interface sections 7.6 and 7.10)
  // ==========================================================================

  bit [31:0] age_a = 32'h0a01_0001;
  bit [31:0] age_b = 32'h0a01_0002;

  function vfw_frame seg(int index, bit from_a, byte unsigned flags, bit [31:0] seq,
                         bit [31:0] ack);
    if (from_a) return tcp(0, age_a, age_b, 16'(41000 + index), 16'd80, flags, seq, ack);
    return tcp(1, age_b, age_a, 16'd80, 16'(41000 + index), flags, seq, ack);
  endfunction

  function vfw_frame datagram(int index, bit from_a, byte unsigned protocol = ProtoUdp,
                              bit vlan_tagged = 0);
    vfw_packet pkt = new();
    pkt.protocol  = protocol;
    pkt.src_addr  = {96'h0, from_a ? age_a : age_b};
    pkt.dst_addr  = {96'h0, from_a ? age_b : age_a};
    pkt.src_port  = from_a ? 16'(42000 + index) : 16'd53;
    pkt.dst_port  = from_a ? 16'd53 : 16'(42000 + index);
    pkt.icmp_type = 8'd8;
    pkt.icmp_id   = 16'(index);
    pkt.frame_len = 64;
    if (vlan_tagged) begin
      pkt.tags        = 1;
      pkt.tag_tpid[0] = 16'h8100;
      pkt.tag_vid[0]  = 12'd5;
    end
    return pkt.build(from_a ? 0 : 1);
  endfunction

  // Frames that leave one connection in each state, and the state expected
  task state_frames(int index, output vfw_frame frames[$], output vfw_tb_conn_state_e state,
                    output bit stateless);
    stateless = 0;
    frames.delete();
    if (index <= 6) begin
      frames.push_back(seg(index, 1, 8'h02, 100, 0));
      if (index >= 1) frames.push_back(seg(index, 0, 8'h12, 500, 101));
      if (index >= 2 && index != 6) frames.push_back(seg(index, 1, 8'h10, 101, 501));
      if (index >= 3 && index != 6) frames.push_back(seg(index, 1, 8'h11, 101, 501));
      if (index >= 4 && index != 6) frames.push_back(seg(index, 0, 8'h11, 501, 102));
      if (index >= 5 && index != 6) frames.push_back(seg(index, 1, 8'h10, 102, 502));
      if (index == 6) begin
        frames.push_back(seg(index, 1, 8'h10, 101, 501));
        frames.push_back(seg(index, 1, 8'h04, 101, 0));
      end
    end
    case (index)
      0: state = TCP_SYN_SENT;
      1: state = TCP_SYN_RECV;
      2: state = TCP_ESTABLISHED;
      3: state = TCP_FIN_WAIT;
      4: state = TCP_CLOSING;
      5: state = TCP_TIME_WAIT;
      6: state = TCP_CLOSED;
      7: begin
        frames.push_back(datagram(index, 1));
        state = PSEUDO_NEW;
      end
      8: begin
        frames.push_back(datagram(index, 1));
        frames.push_back(datagram(index, 0));
        state = PSEUDO_ESTABLISHED;
      end
      9: begin
        frames.push_back(datagram(index, 1, ProtoIcmp));
        state = PSEUDO_NEW;
      end
      default: begin
        frames.push_back(datagram(index, 1, ProtoUdp, 1));
        stateless = 1;
      end
    endcase
  endtask

  task aging_states();
    bit       ok;
    string    keys[11];
    longint   last[11];
    int       ticks[8] = '{40, 70, 55, 25, 45, 85, 30, 100};
    stateful_setup(ok);
    if (!ok) return;
    set_tick(16);
    set_all_timeouts(TimeoutMax);
    env.set_zone(3, ZONE_STATELESS, ACT_DROP);
    env.set_vlan(0, 0, 1, 12'd5, 4'd3);

    // One connection per state, checked in the model before the timeouts
    // are lowered
    for (int index = 0; index < 11; index++) begin
      vfw_frame           frames[$];
      vfw_tb_conn_state_e state;
      bit                 stateless;
      state_frames(index, frames, state, stateless);
      foreach (frames[i]) send_spaced(frames[i], 60);
      keys[index] = frame_key(frames[0]);
      last[index] = frames[frames.size() - 1].first_cycle;
      env.cycles(40);
      sweep.settle(env.cif.cycle);
      if (!sweep.conns.exists(keys[index]))
        env.fail($sformatf("connection %0d not held by the model", index));
      else if (!stateless && sweep.conns[keys[index]].state != state)
        env.fail($sformatf("connection %0d in %s, wanted %s", index,
                           sweep.conns[keys[index]].state.name(), state.name()));
    end
    resolve_all();
    for (int s = 0; s < 8; s++) set_timeout(vfw_tb_timeout_e'(s), ticks[s]);

    // Every connection ages by its own timeout, within one pass of it
    for (int index = 0; index < 11; index++) begin
      bit              found;
      vfw_tb_delete_t  record;
      vfw_tb_timeout_e s;
      string           key;
      if (!sweep.conns.exists(keys[index])) begin
        foreach (sweep.deleted[i]) if (sweep.deleted[i].key == keys[index]) found = 1;
        if (!found) env.fail($sformatf("connection %0d gone from the model with no event", index));
        continue;
      end
      s = sweep.timeout_of(sweep.conns[keys[index]]);
      // Copied first, since Verilator frees an array element passed to a
      // timed task twice
      key = keys[index];
      wait_deleted(key, 0, aging_limit(ticks[s]) - (env.cif.cycle - last[index]), found,
                   record);
      if (!found) begin
        env.fail($sformatf("connection %0d (%s) not aged within %0d ticks of its timeout",
                           index, s.name(), PassTicks));
        continue;
      end
      $display("AGING: connection %0d %s timeout %0d ticks, delete reason %s %0d cycles after its last frame",
               index, s.name(), ticks[s], record.reason.name(), record.cycle - last[index]);
    end

    // A segment of an aged TCP connection finds none, and a datagram of an
    // aged UDP flow opens a new one
    begin
      send_spaced(seg(2, 1, 8'h10, 101, 501));
      expect_last(0, ACT_DROP, DROP_TCP_NO_CONN, "ACK of the aged connection");
      send_spaced(datagram(7, 1));
      expect_last(0, ACT_FORWARD, DROP_NONE, "datagram of the aged flow");
    end
    finish_traffic();
    check_occupancy("after aging");
  endtask

  // ==========================================================================
  // Flow-state model cases 2.4 and 2.5
  // ==========================================================================

  // 2.4 An in-window ACK of an idle established connection, sent at idle
  // times that run across its timeout, each on a key of its own. The
  // sweeper's visit is not placed. Interface section 7.10 gives what holds
  // whatever its cycle: an ACK sent within the timeout leaves, one sent
  // later either leaves or finds no connection, a connection whose ACK left
  // survives and its next ACK leaves too, one that found none was deleted
  // as idle, and every connection left idle is deleted within one pass
  // plus its timeout. A connection refreshed within its timeout survives
  // while a companion left idle is deleted twice, because the sweeper reads
  // every bucket in turn and so visits the refreshed one in between.
  localparam int unsigned CaseAgingTimeout = 40;
  localparam int          CaseAgingRounds  = 18;

  int case_survived;
  int case_deleted;
  int case_running;

  task case_open(bit [15:0] a_port, output vfw_frame last);
    send_spaced(key0(1, 8'h02, 1000, 0, 0, a_port));
    send_spaced(key0(0, 8'h12, 9000, 1001, 0, a_port));
    last = key0(1, 8'h10, 1001, 9001, 0, a_port);
    send_spaced(last);
  endtask

  // One key: opened, left idle for the given cycles, then an ACK
  task case_probe(int round, longint idle);
    bit [15:0]      a_port = 16'(1100 + round);
    string          key = frame_key(key0(1, 8'h10, 1001, 9001, 0, a_port));
    vfw_frame       last, probe, second;
    bit             found;
    vfw_tb_delete_t record;
    case_open(a_port, last);
    while (env.cif.cycle < last.first_cycle + idle) env.cycles(1);
    probe = key0(1, 8'h10, 1001, 9001, 0, a_port);
    env.send(0, probe);
    env.cycles(150);
    if (left(probe)) begin
      case_survived++;
      sweep.refresh_open.delete(key);
      second = key0(1, 8'h10, 1001, 9001, 0, a_port);
      env.send(0, second);
      env.cycles(150);
      if (!left(second))
        env.fail($sformatf("idle %0d: second ACK after a forwarded one did not leave", idle));
      if (deletes_of(key, last.first_cycle, second.first_cycle + 150) != 0)
        env.fail($sformatf("idle %0d: delete record although the ACK was forwarded", idle));
      wait_deleted(key, second.first_cycle, aging_limit(CaseAgingTimeout), found, record);
    end else begin
      case_deleted++;
      wait_deleted(key, last.first_cycle, aging_limit(CaseAgingTimeout), found, record);
    end
    if (!found) env.fail($sformatf("idle %0d: key not aged within one pass of its timeout", idle));
    else if (record.reason != DELETE_IDLE)
      env.fail($sformatf("idle %0d: delete reason %s", idle, record.reason.name()));
    else
      $display("FLOW_CASE: ACK after %0d idle cycles %s, idle delete %0d cycles after the last accepted frame",
               idle, left(probe) ? "forwarded" : "found no connection",
               record.cycle - (left(probe) ? second.first_cycle : last.first_cycle));
    case_running--;
  endtask

  task flow_case_aging();
    longint         timeout_cycles;
    bit [15:0]      kept_port = 16'd1200;
    bit [15:0]      companion_port = 16'd1201;
    string          kept, companion;
    vfw_frame       last;
    vfw_frame       refreshes[$];
    bit             found;
    bit             refreshing = 1;
    vfw_tb_delete_t first_delete, second_delete;
    start_monitor();
    set_tick(8);
    set_all_timeouts(TimeoutMax);
    set_timeout(TIMEOUT_EST, CaseAgingTimeout);
    timeout_cycles = longint'(CaseAgingTimeout) * sweep.tick_divider;
    kept      = frame_key(key0(1, 8'h10, 1001, 9001, 0, kept_port));
    companion = frame_key(key0(1, 8'h10, 1001, 9001, 0, companion_port));

    // Refreshed connection against a companion deleted twice
    case_open(kept_port, last);
    fork
      while (refreshing) begin
        vfw_frame f;
        env.cycles(int'(timeout_cycles / 2));
        if (!refreshing) break;
        f = key0(1, 8'h10, 1001, 9001, 0, kept_port);
        refreshes.push_back(f);
        env.send(0, f);
      end
    join_none
    case_open(companion_port, last);
    wait_deleted(companion, last.first_cycle, aging_limit(CaseAgingTimeout), found, first_delete);
    if (found) begin
      case_open(companion_port, last);
      wait_deleted(companion, last.first_cycle, aging_limit(CaseAgingTimeout), found,
                   second_delete);
    end
    refreshing = 0;
    env.cycles(200);
    if (!found) env.fail("the idle companion was not deleted twice within one pass of its timeout");
    foreach (refreshes[i]) if (!left(refreshes[i]))
      env.fail($sformatf("refreshing ACK %0d of the kept key did not leave", i));
    if (deletes_of(kept, 0, env.cif.cycle) != 0)
      env.fail("the refreshed key was deleted");
    if (found)
      $display("FLOW_CASE: refreshed key kept over %0d ACKs while the companion was deleted at %0d and %0d",
               refreshes.size(), first_delete.cycle, second_delete.cycle);

    // ACKs at idle times across the timeout, keys started 400 cycles apart
    for (int round = 0; round < CaseAgingRounds; round++) begin
      longint idle = (round < 4) ? timeout_cycles - 192 + 32 * round :
                                   timeout_cycles + 311 * (round - 3);
      case_running++;
      fork
        automatic int     r = round;
        automatic longint i = idle;
        case_probe(r, i);
      join_none
      env.cycles(400);
    end
    wait (case_running == 0);
    $display("FLOW_CASE: 2.4 over %0d idle times, connection survived %0d, deleted first %0d",
             CaseAgingRounds, case_survived, case_deleted);
    collect_failures();
  endtask

  // 2.5 Eviction against a refreshing ACK, at the layout size. The table is
  // filled past its size with idle UDP flows between A and B, key 0 is
  // established, and the evict policy is set. In each round port 1 sends a
  // new flow and port 0 an in-window ACK of key 0 at an offset from it. The
  // keyed hashes are not known, so whether the new flow's buckets hold key 0
  // is not chosen; key 0 is then either kept and refreshed, or evicted
  // before the ACK, which finds no connection.
  task flow_case_evict();
    int             refused;
    string          key;
    int             kept = 0;
    int             evicted = 0;
    start_monitor();
    sweep.full_threshold = BothBucketsWays;
    set_tick(64);
    set_all_timeouts(TimeoutMax);
    set_evict_idle(8);
    check_capacity();
    set_policy(OVERFLOW_REFUSE);
    key = frame_key(key0(1, 8'h10, 1001, 9001));
    key0_established(1000, 9000);
    resolve_all();
    for (int sent = 0; sent < sweep.conn_limit * 3 / 2; sent += 16) begin
      int from = env.sb.items[0].size();
      for (int i = 0; i < 16; i++) begin
        vfw_frame f = new_udp(0, a4, b4);
        f.min_period = 8;
        env.send(0, f);
      end
      env.drain(120);
      resolve_since(0, from);
    end
    set_policy(OVERFLOW_EVICT);
    for (int offset = -8; offset <= 8; offset++) begin
      vfw_frame flow = new_udp(1, b4, a4);
      vfw_frame ack  = key0(1, 8'h10, 1001, 9001);
      if (!sweep.conns.exists(key)) begin
        key0_established(1000, 9000);
        resolve_all();
      end
      // Key 0 idle past EVICT_IDLE before the round
      env.cycles(64 * 10);
      if (offset < 0) begin
        env.send(0, ack);
        env.cycles(-offset);
        env.send(1, flow);
      end else begin
        env.send(1, flow);
        env.cycles(offset);
        env.send(0, ack);
      end
      env.cycles(200);
      resolve_since(1, env.sb.items[1].size() - 1);
      if (left(ack)) begin
        kept++;
        sweep.refresh_open.delete(key);
        if (deletes_of(key, ack.first_cycle - 200, env.cif.cycle) != 0)
          env.fail($sformatf("offset %0d: key 0 deleted although its ACK was forwarded", offset));
      end else begin
        evicted++;
        expect_last(0, ACT_DROP, DROP_TCP_NO_CONN, $sformatf("ACK at offset %0d", offset));
      end
    end
    $display("FLOW_CASE: 2.5 over 17 offsets, key 0 kept %0d, evicted first %0d, evictions %0d",
             kept, evicted, sweep.deletes_by_reason[DELETE_EVICT]);
    // Without one eviction the case has not met the evictor at all
    if (sweep.deletes_by_reason[DELETE_EVICT] == 0)
      env.fail("no connection was evicted in the 17 rounds");
    collect_failures();
  endtask

  // ==========================================================================
  // A flow refreshed as the sweeper reads it (interface section 7.10)
  // ==========================================================================

  // Each key is opened and left idle so that it has just passed its timeout
  // when the sweeper next reads its bucket, and an ACK of it is sent at an
  // offset from that read. The read's cycle is predicted from the key's own
  // earlier delete records, one pass apart. The specification re-reads the
  // connection under the sweeper's lock and deletes it only if still idle,
  // but gives no port-visible cycle that separates a refreshing ACK from one
  // that waits for the delete. Both outcomes are therefore accepted and
  // counted by offset: an ACK that left must leave the connection alive,
  // so that its next ACK leaves as well and no delete record comes before
  // that, and an ACK that found no connection must follow an idle delete.
  localparam int RefreshKeys     = 16;
  localparam int RefreshRounds   = 4;
  localparam int RefreshEarliest = -48;
  localparam int RefreshSpan     = 64;
  // Cycles from the sweeper's read to its delete record at the port, taken
  // as at most this when a key is made idle before the read
  localparam int RefreshRecordLag = 48;

  int refresh_kept[int];
  int refresh_lost[int];
  int refresh_running;
  int refresh_late;
  // ACKs that found no connection although their first beat came before
  // the delete record, so that they met the sweeper's operation
  int refresh_waited;

  task refresh_key(int index);
    bit [15:0]      a_port = 16'(1300 + index);
    string          key = frame_key(key0(1, 8'h10, 1001, 9001, 0, a_port));
    longint         timeout_cycles = longint'(sweep.timeout[TIMEOUT_EST]) * sweep.tick_divider;
    longint         first_record, last_record, pass;
    int             passes;
    vfw_frame       last;
    bit             found;
    vfw_tb_delete_t record;

    // Two idle deletes one pass apart
    case_open(a_port, last);
    wait_deleted(key, last.first_cycle, aging_limit(sweep.timeout[TIMEOUT_EST]), found, record);
    if (found) begin
      first_record = record.cycle;
      case_open(a_port, last);
      wait_deleted(key, last.first_cycle, aging_limit(sweep.timeout[TIMEOUT_EST]), found, record);
    end
    if (!found) begin
      env.fail($sformatf("key %0d not aged within one pass of its timeout", index));
      refresh_running--;
      return;
    end
    last_record = record.cycle;
    passes = 1;
    pass = last_record - first_record;

    for (int round = 0; round < RefreshRounds; round++) begin
      int       offset = RefreshEarliest + (index * 7 + round * RefreshKeys * 7) % RefreshSpan;
      longint   visit = last_record + pass;
      longint   open_at = visit - RefreshRecordLag - timeout_cycles - 3 * sweep.tick_divider;
      vfw_frame syn, reply, probe, second;
      bit       kept;

      // The handshake ends at open_at
      while (env.cif.cycle < open_at - 160) env.cycles(1);
      syn = key0(1, 8'h02, 1000, 0, 0, a_port);
      send_spaced(syn);
      send_spaced(key0(0, 8'h12, 9000, 1001, 0, a_port));
      while (env.cif.cycle < open_at) env.cycles(1);
      last = key0(1, 8'h10, 1001, 9001, 0, a_port);
      env.send(0, last);
      while (env.cif.cycle < visit + offset) env.cycles(1);
      probe = key0(1, 8'h10, 1001, 9001, 0, a_port);
      env.send(0, probe);
      env.cycles(150);
      kept = left(probe);
      if (kept) begin
        refresh_kept[offset]++;
        sweep.refresh_open.delete(key);
        second = key0(1, 8'h10, 1001, 9001, 0, a_port);
        env.send(0, second);
        env.cycles(150);
        if (!left(second))
          env.fail($sformatf("key %0d offset %0d: ACK after a forwarded one did not leave", index,
                             offset));
        if (deletes_of(key, last.first_cycle, second.first_cycle + 150) != 0)
          env.fail($sformatf("key %0d offset %0d: delete record although its ACK was forwarded",
                             index, offset));
        wait_deleted(key, second.first_cycle, aging_limit(sweep.timeout[TIMEOUT_EST]), found,
                     record);
        passes += 2;
      end else begin
        refresh_lost[offset]++;
        wait_deleted(key, last.first_cycle, aging_limit(sweep.timeout[TIMEOUT_EST]), found,
                     record);
        passes += 1;
      end
      if (!found) begin
        env.fail($sformatf("key %0d offset %0d: no idle delete within one pass of its timeout",
                           index, offset));
        break;
      end
      if (record.reason != DELETE_IDLE)
        env.fail($sformatf("key %0d: delete reason %s", index, record.reason.name()));
      if (!kept && record.cycle > probe.first_cycle) refresh_waited++;
      if (record.cycle < visit - pass / 2 || record.cycle > visit + pass / 2 + (kept ? pass : 0))
        refresh_late++;
      last_record = record.cycle;
      pass = (last_record - first_record) / passes;
    end
    refresh_running--;
  endtask

  task aging_refresh();
    bit ok;
    int kept = 0;
    int lost = 0;
    int both = 0;
    stateful_setup(ok);
    if (!ok) return;
    set_tick(8);
    set_all_timeouts(TimeoutMax);
    set_timeout(TIMEOUT_EST, 40);
    for (int k = 0; k < RefreshKeys; k++) begin
      refresh_running++;
      fork
        automatic int index = k;
        refresh_key(index);
      join_none
      env.cycles(300);
    end
    wait (refresh_running == 0);
    for (int offset = RefreshEarliest; offset < RefreshEarliest + RefreshSpan; offset++) begin
      int k = refresh_kept.exists(offset) ? refresh_kept[offset] : 0;
      int l = refresh_lost.exists(offset) ? refresh_lost[offset] : 0;
      if (k + l == 0) continue;
      kept += k;
      lost += l;
      if (k > 0 && l > 0) both++;
      $display("AGING: offset %0d from the predicted record, ACK forwarded %0d, found no connection %0d",
               offset, k, l);
    end
    $display("AGING: %0d ACKs around the sweeper's read forwarded with the connection kept, %0d found it deleted (%0d of them begun before its delete record), %0d offsets saw both, %0d records over half a pass from the prediction",
             kept, lost, refresh_waited, both, refresh_late);
    if (kept == 0 || lost == 0)
      env.fail("the ACKs did not fall on both sides of the sweeper's read");
    resolve_all();
    finish_traffic();
    check_occupancy("after the refresh race");
  endtask

  // ==========================================================================
  // Commits and the walk (interface section 8.2)
  // ==========================================================================

  // Rule set of 32 hit flows: rule 0 denies the TCP flows that port 0
  // originates (source ports 20000 to 20063, destination 443), rule 1
  // allows everything with the mirror bit
  function void reval_rules(ref vfw_rule rules[$]);
    vfw_rule deny = new();
    vfw_rule allow = allow_all();
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.sport_lo    = 16'd20000;
    deny.sport_hi    = 16'd20063;
    deny.dport_lo    = 16'd443;
    deny.dport_hi    = 16'd443;
    allow.mirror     = 1;
    rules.delete();
    rules.push_back(deny);
    rules.push_back(allow);
  endfunction

  // A revalidating commit that denies live connections while both ports
  // carry hits of every flow. The denied flows are deleted with revalidate
  // events, and the others take the new rule and mirror bit.
  task commit_revalidate();
    bit      ok;
    vfw_rule rules[$];
    int      denied = 0;
    hit_setup(ok);
    if (!ok) return;
    resolve_all();
    set_policy(OVERFLOW_REFUSE, 1);
    foreach (flows[i]) if (flows[i].tcp && flows[i].orig_port == 0) denied++;
    reval_rules(rules);
    fork
      begin
        for (int i = 0; i < 600; i++)
          for (int p = 0; p < Ports; p++) begin
            vfw_frame f = hit_frame(p, 60 + 4 * (i % 8));
            f.min_period = 10;
            env.send(p, f);
          end
      end
      load_rules(rules, ok);
    join
    finish_traffic();
    print_outcomes("COMMIT");

    // After the walk: denied flows find no connection, the rest are mirrored
    // with the new rule
    foreach (flows[i]) begin
      vfw_frame f = flows[i].data(0, flows[i].min_length() + 8);
      send_spaced(f, 40);
      if (flows[i].tcp && flows[i].orig_port == 0)
        expect_last(f.port, ACT_DROP, DROP_TCP_NO_CONN, "denied flow after the walk");
      else if (!item_of(f).host_seen) env.fail($sformatf("%s not mirrored after the walk",
                                                         f.describe()));
    end
    finish_traffic();
    check_events_done(denied, DELETE_REVALIDATE);
    check_occupancy("after the revalidating commit");
  endtask

  // Every delete the model expects arrived or was counted in EVENT_DROPS
  task check_events_done(int wanted, vfw_tb_delete_e reason);
    bit [31:0] drops;
    env.read(SweepRegEventDrops, drops);
    $display("COMMIT: %0d delete events of reason %s, %0d still expected, EVENT_DROPS %0d",
             sweep.deletes_by_reason[reason], reason.name(), sweep.expect_gone.num(), drops);
    if (sweep.deletes_by_reason[reason] + int'(drops) < wanted ||
        sweep.deletes_by_reason[reason] > wanted)
      env.fail($sformatf("%0d delete events of reason %s and %0d dropped, expected %0d",
                         sweep.deletes_by_reason[reason], reason.name(), drops, wanted));
    if (sweep.expect_gone.num() > int'(drops))
      env.fail($sformatf("%0d deletes with no event and %0d event records dropped",
                         sweep.expect_gone.num(), drops));
  endtask

  // A keep commit of an edit build that removes the TCP rule. TCP
  // connections are retired: they keep forwarding, carry no rule, and count
  // against the retired-rule counter. UDP connections keep their rule,
  // retagged to the new generation. Mirroring in zone 0 shows every
  // decision's rule and generation on the host port.
  task commit_retired();
    bit      ok;
    vfw_rule rules[$];
    vfw_rule tcp_rule = allow_all();
    vfw_rule rest = allow_all();
    longint  retired_before[2], retired_after[2];
    longint  slot_before[2], slot_after[2];
    int      tcp_frames = 0;
    longint  tcp_bytes = 0;
    int      udp_frames = 0;
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 1);
    tcp_rule.proto_value = ProtoTcp;
    tcp_rule.proto_mask  = 8'hff;
    rules.push_back(tcp_rule);
    rules.push_back(rest);
    load_rules(rules, ok);
    if (!ok) return;
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++)
        for (int i = 0; i < 2; i++) flows.push_back(new_flow(kind[0], kind[1], p, i));
    open_flows(flows);
    resolve_all();
    set_policy(OVERFLOW_REFUSE, 0);

    // Edit build without slot 0, committed under traffic
    fork
      begin
        for (int i = 0; i < 300; i++) begin
          vfw_frame f = hit_frame(i % 2, 80);
          f.min_period = 12;
          env.send(i % 2, f);
        end
      end
      begin
        loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
        loader.begin_build(0, ok);
        if (ok) loader.remove(0, ok);
        if (ok) loader.commit(ok);
      end
    join
    env.drain();
    if (!ok) return;

    // After the walk every TCP frame counts as retired, and nothing more
    // against slot 0 (now free) or slot 1 beyond the UDP frames
    read_word64(SweepRegRetiredPackets, retired_before[0]);
    read_word64(SweepRegRetiredBytes, retired_before[1]);
    read_word64(SweepRegRuleCounterBase + 16'h0, slot_before[0]);
    read_word64(SweepRegRuleCounterBase + 16'h10, slot_before[1]);
    foreach (flows[i])
      for (int side = 0; side < 2; side++) begin
        vfw_frame f = flows[i].data(side, 100);
        f.min_period = 20;
        env.send(f.port, f);
        if (flows[i].tcp) begin
          tcp_frames++;
          tcp_bytes += f.length();
        end else udp_frames++;
      end
    env.drain();
    read_word64(SweepRegRetiredPackets, retired_after[0]);
    read_word64(SweepRegRetiredBytes, retired_after[1]);
    read_word64(SweepRegRuleCounterBase + 16'h0, slot_after[0]);
    read_word64(SweepRegRuleCounterBase + 16'h10, slot_after[1]);
    $display("COMMIT: retired packets %0d, bytes %0d for %0d TCP frames of %0d bytes; slot 1 %0d for %0d UDP frames",
             retired_after[0] - retired_before[0], retired_after[1] - retired_before[1],
             tcp_frames, tcp_bytes, slot_after[1] - slot_before[1], udp_frames);
    if (retired_after[0] - retired_before[0] != tcp_frames)
      env.fail($sformatf("retired-rule packets rose by %0d, %0d frames of retired connections",
                         retired_after[0] - retired_before[0], tcp_frames));
    if (retired_after[1] - retired_before[1] != tcp_bytes)
      env.fail($sformatf("retired-rule bytes rose by %0d, %0d bytes of retired connections",
                         retired_after[1] - retired_before[1], tcp_bytes));
    if (slot_after[0] != slot_before[0])
      env.fail($sformatf("removed slot 0 counted %0d frames after the walk",
                         slot_after[0] - slot_before[0]));
    if (slot_after[1] - slot_before[1] != udp_frames)
      env.fail($sformatf("slot 1 counted %0d frames, %0d UDP frames sent",
                         slot_after[1] - slot_before[1], udp_frames));
    finish_traffic();
    check_occupancy("after the keep commit");
  endtask

  // Flows opened from port 0 so that the walk has many connections to
  // look up again
  task open_many(int count);
    int from = env.sb.items[0].size();
    for (int i = 0; i < count; i++) begin
      vfw_frame f = new_udp(0);
      f.min_period = 8;
      env.send(0, f);
    end
    env.drain(120);
    resolve_since(0, from);
  endtask

  // A class member, since Verilator gives a join_none process its own copy
  // of a task's local variable, so that the flood would never stop
  bit flooding;

  // A revalidating commit, then a random-tuple SYN flood on port 1 with hits
  // on port 0 while the walk runs. The shadow is built and committed before
  // the flood, because loader commands wait for idle ACL cycles (register
  // chapter, section 6.5). The flood's ACL lookups per cycle are measured
  // from its first SYN to the LOAD_STATUS read that shows the walk ended.
  // Every flood SYN goes to a denied port, so each lookup counts as
  // acl_deny and the flood opens no connection.
  task commit_flood();
    bit               ok;
    vfw_rule          rules[$];
    vfw_rule          deny = new();
    vfw_load_status_t st;
    longint           busy[2], denied[2];
    longint           window_lo, window_hi;
    real              rate;
    hit_setup(ok);
    if (!ok) return;
    resolve_all();
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd8192;
    deny.dport_hi    = 16'd65535;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    open_many(plusarg_int("WALK_FLOWS", 96));
    set_policy(OVERFLOW_REFUSE, 1);

    // Commit the same set again and start the flood once the flip is done
    loader.begin_build(1, ok);
    foreach (rules[i]) if (ok) loader.add(loader.free_slot(), rules[i], ok);
    if (!ok) return;
    loader.shadow_to_model();
    env.model.revalidate_all(!env.model.generation);
    env.model.commit_open = 1;
    env.cycles(loader.tag_window);
    loader.command(LOAD_COMMIT, st);
    if (st.result != LOAD_OK) env.fail($sformatf("COMMIT: LOAD_STATUS result %0d", st.result));
    env.model.generation = !env.model.generation;
    env.model.commits_made++;
    loader.commits_seen++;
    loader.build_open = 0;
    env.model.commit_open = 0;
    if (!st.draining) $display("FLOOD: the walk ended before the flood began");
    env.model.busy_port[1] = 1;
    flooding = 1;
    env.read_counter(1, DROP_CLASSIFIER_BUSY, busy[0]);
    env.read_counter(1, DROP_ACL_DENY, denied[0]);
    fork
      while (flooding) begin
        env.send(1, tcp(1, $urandom(), $urandom(), 16'($urandom()),
                        16'($urandom_range(8192, 65535)), 8'h02, $urandom(), 0));
        env.send(0, hit_frame(0, 60));
        while (env.rx[1].queue.size() > 4) env.cycles(1);
      end
    join_none
    while (env.rx[1].sent == 0 || env.rx[1].idle()) env.cycles(1);
    window_lo = env.cif.cycle;
    loader.poll(st, 1);
    window_hi = env.cif.cycle;
    env.read_counter(1, DROP_CLASSIFIER_BUSY, busy[1]);
    env.read_counter(1, DROP_ACL_DENY, denied[1]);
    env.model.walk_done();
    begin
      int old = !env.model.generation;
      foreach (loader.member[old][s]) loader.member[old][s] = 0;
    end
    env.cycles(500);
    flooding = 0;
    env.drain();
    rate = real'(denied[1] - denied[0]) / real'(window_hi - window_lo);
    $display("FLOOD: walk under the flood for %0d cycles: %0d SYNs looked up and denied, %0d classifier_busy",
             window_hi - window_lo, denied[1] - denied[0], busy[1] - busy[0]);
    $display("FLOOD: %0.4f lookups per cycle during the walk, %0.2f million per second, target %0.4f",
             rate, rate * 575.0, WalkFloodRate);
    if (window_hi - window_lo < 2000)
      env.fail($sformatf("the walk ran %0d cycles under the flood, too few to measure",
                         window_hi - window_lo));
    else if (rate < WalkFloodRate)
      env.fail($sformatf("flood lookups %0.4f per cycle during the walk, target %0.4f", rate,
                         WalkFloodRate));
    foreach (env.sb.items[0][i])
      if (!env.sb.items[0][i].tx_seen && !env.sb.items[0][i].may_drop &&
          env.sb.items[0][i].decision.action == ACT_FORWARD)
        env.fail($sformatf("port 0 lost %s during the walk", env.sb.items[0][i].frame.describe()));
    finish_traffic();
  endtask

  // ==========================================================================
  // Flush under traffic (interface sections 7.9 and 9)
  // ==========================================================================

  task flush_events();
    bit        ok;
    bit [31:0] status;
    int        held;
    hit_setup(ok);
    if (!ok) return;
    resolve_all();
    held = sweep.conns.num();
    fork
      begin
        for (int i = 0; i < 400; i++) begin
          vfw_flow fl = flows[$urandom_range(0, flows.size() - 1)];
          vfw_frame f;
          if (!fl.tcp) continue;
          f = fl.data(fl.orig_port == 0 ? 0 : 1, 80);
          f.min_period = 10;
          env.send(f.port, f);
        end
      end
      begin
        env.cycles(1500);
        env.model.flushing = 1;
        env.cycles(48);
        env.set_ctrl(0, 0, OVERFLOW_REFUSE, 1);
        // STATUS may still show the table ready in the first cycles
        begin
          int waited = 0;
          do begin
            env.read(RegStatus, status);
            env.cycles(8);
            waited += 8;
          end while (status[StatusTableReady] && waited < 4000);
          if (status[StatusTableReady]) env.fail("STATUS.table_ready stayed high after the flush");
        end
        env.wait_table_ready(TableInitCycles, ok);
        if (!ok) env.fail("table not ready after the flush");
      end
    join
    env.drain();
    env.model.flush_done();
    check_events_done(held, DELETE_FLUSH);
    env.read(RegStatus, status);
    if (!status[StatusTableEmpty]) env.fail("STATUS.table_empty low after the flush");
    foreach (flows[i]) if (flows[i].tcp) begin
      vfw_frame f = flows[i].data(0, 80);
      send_spaced(f, 40);
      expect_last(f.port, ACT_DROP, DROP_TCP_NO_CONN, "segment after the flush");
    end
    finish_traffic();
    print_outcomes("FLUSH");
    check_occupancy("after the flush");
  endtask

  // ==========================================================================
  // Reset while the commit walk runs
  // ==========================================================================

  task reset_walk();
    bit        ok;
    vfw_rule   rules[$];
    bit [31:0] word;
    bit        caught = 0;
    hit_setup(ok);
    if (!ok) return;
    resolve_all();
    open_many(480);
    set_policy(OVERFLOW_REFUSE, 1);
    reval_rules(rules);
    loader.begin_build(1, ok);
    foreach (rules[i]) if (ok) loader.add(loader.free_slot(), rules[i], ok);
    if (!ok) return;

    // Commit with hits running, and reset as soon as LOAD_STATUS shows the
    // walk under way
    loader.shadow_to_model();
    env.model.revalidate_all(!env.model.generation);
    env.model.commit_open = 1;
    for (int i = 0; i < 200; i++) begin
      vfw_frame f = hit_frame(i % 2, 80);
      f.min_period = 10;
      env.send(i % 2, f);
    end
    env.write(RegLoadCmd, 32'(LOAD_COMMIT));
    for (int i = 0; i < 4000 && !caught; i++) begin
      env.read(RegLoadStatus, word);
      caught = word[3];
    end
    if (!caught) env.fail("LOAD_STATUS never showed the commit draining");
    $display("COMMIT: reset at cycle %0d with LOAD_STATUS %08h", env.cif.cycle, word);
    foreach (env.rx[p]) env.rx[p].queue.delete();
    env.reset();
    loader.reset();
    sweep.deleted.delete();
    env.cycles(BufferInitCycles);
    zones_all(ZONE_STATEFUL, ACT_DROP);
    env.wait_table_ready(TableInitCycles, ok);
    if (!ok) env.fail("table not ready after the reset in mid-walk");
    env.read(RegLoadStatus, word);
    if (word != 32'h0) env.fail($sformatf("LOAD_STATUS %08h after reset", word));
    expect_status_empty(1, "after the reset in mid-walk");

    // A new set loads and commits, and flows open under it
    rules.delete();
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) env.fail("no commit after the reset in mid-walk");
    send_spaced(tcp(0, 32'h0a09_0001, 32'h0a09_0002, 16'd5000, 16'd80, 8'h02, 7, 0));
    expect_last(0, ACT_FORWARD, DROP_NONE, "SYN after the reset");
    finish_traffic();
    if (sweep.deleted.size() != 0)
      env.fail($sformatf("%0d delete events after the reset", sweep.deleted.size()));
    check_occupancy("after the reset in mid-walk");
  endtask
endclass
