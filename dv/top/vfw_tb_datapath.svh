// ============================================================================
// vfw_tb_datapath.svh : discard latency, ACL choice, host copies, buckets
// ============================================================================

class vfw_datapath_tests extends vfw_sweep_tests;
  // Release limit of a frame decided without a lookup, and of a hit
  localparam int LatencyLimit = 64;
  // Distance of the allowed refusal share from the model's mean, in
  // standard deviations of the model's share over as many keys
  localparam real Sigmas = 4.0;

  static function bit owns(string name);
    return name inside {"discard_latency", "hit_behind_flood", "host_pause", "host_tail_drop",
                        "bucket_choice"};
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    env.test_name = name;
    if (!owns(name)) begin
      super.run(name);
      return;
    end
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "discard_latency":  discard_latency();
      "hit_behind_flood": hit_behind_flood();
      "host_pause":       host_pause();
      "host_tail_drop":   host_tail_drop();
      "bucket_choice":    bucket_choice();
      default: ;
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================

  function vfw_rule proto_rule(byte unsigned protocol);
    vfw_rule r = new();
    r.proto_value = protocol;
    r.proto_mask  = 8'hff;
    r.action      = ACT_FORWARD;
    return r;
  endfunction

  function vfw_frame tagged_udp(int length, int port, bit [11:0] vid);
    vfw_packet pkt = gen.base(length, 1, vid);
    pkt.tag_tpid[0] = 16'h8100;
    pkt.protocol    = ProtoUdp;
    return pkt.build(port);
  endfunction

  // Worst first-beat latency of the port's forwarded frames of one source.
  // Frames that the scoreboard allowed to be dropped need not leave.
  function longint worst_latency(int port, int from, vfw_source_e source, output int count,
                                 output real mean);
    longint worst = 0;
    longint sum = 0;
    count = 0;
    for (int i = from; i < env.sb.items[port].size(); i++) begin
      vfw_sb_item e = env.sb.items[port][i];
      longint     cycles;
      if (e.decision.source != source || e.decision.action != ACT_FORWARD) continue;
      if (!e.tx_seen) begin
        if (!e.may_drop) env.fail($sformatf("%s did not leave", e.frame.describe()));
        continue;
      end
      cycles = e.tx_cycle - e.frame.first_cycle;
      if (cycles > worst) worst = cycles;
      sum += cycles;
      count++;
    end
    mean = count > 0 ? real'(sum) / real'(count) : 0.0;
    return worst;
  endfunction

  // ==========================================================================
  // Short bypass frames right behind long discarded frames
  // ==========================================================================

  // Zone 0 (untagged) is stateless and drops non-IP frames and misses, zone 2
  // (VID 7) is bypass. Port 0 alone carries traffic, at line rate.
  task discard_latency();
    string   kind = "non_ip";
    int      rounds = plusarg_int("ROUNDS", 4);
    int      count;
    int      long_frames = 0;
    real     mean;
    longint  worst;
    longint  dropped;
    vfw_rule rules[$];
    bit      ok;
    void'($value$plusargs("DISCARD=%s", kind));
    env.test_name = {"discard_latency_", kind};
    need_table(ZONE_STATELESS);
    rules.push_back(proto_rule(ProtoTcp));
    load_rules(rules, ok);
    if (!ok) return;
    env.set_zone(2, ZONE_BYPASS);
    env.set_vlan(0, 0, 1, 12'd7, 4'd2);
    env.cycles(20);

    for (int round = 0; round < rounds; round++) begin
      if (kind == "mixed") begin
        repeat (24) begin
          int length = $urandom_range(1500, 9212);
          if ($urandom_range(0, 1) == 0) env.send(0, gen.non_ip(length).build(0));
          else env.send(0, udp(length, 0));
          long_frames++;
          repeat ($urandom_range(4, 40))
            env.send(0, tagged_udp($urandom_range(0, 3) == 0 ? $urandom_range(61, 300) : 60, 0,
                                   12'd7));
        end
      end else begin
        env.send(0, kind == "acl_deny" ? udp(9212, 0) : gen.non_ip(9212).build(0));
        long_frames++;
        repeat (100) env.send(0, tagged_udp(60, 0, 12'd7));
      end
      env.drain();
    end
    env.check_counters();

    worst = worst_latency(0, 0, SRC_BYPASS, count, mean);
    env.read_counter(0, kind == "acl_deny" ? DROP_ACL_DENY : DROP_NON_IP, dropped);
    $display("LATENCY: bypass frames behind discarded %s frames, port 0 frames %0d max %0d mean %0.1f cycles",
             kind, count, worst, mean);
    if (kind != "mixed" && dropped != long_frames)
      env.fail($sformatf("%0d long frames dropped as %s, %0d sent", dropped, kind, long_frames));
    if (count == 0) env.fail("no bypass frame measured");
    if (worst > LatencyLimit)
      env.fail($sformatf("bypass frame left %0d cycles after its first beat, limit %0d", worst,
                         LatencyLimit));
  endtask

  // ==========================================================================
  // Hits of port 0 behind its own SYNs, SYN flood on port 1
  // ==========================================================================

  task hit_behind_flood();
    int        cap = plusarg_int("MISS_CAP", 24);
    int        frames = plusarg_int("FRAMES", 3000);
    int        from = 0;
    int        sent = 0;
    int        syns = 0;
    int        runs = 0;
    int        count;
    int        syn_count;
    real       mean;
    real       syn_mean;
    longint    worst;
    longint    syn_worst;
    longint    wire_time = 0;
    bit [31:0] word;
    vfw_rule   rules[$];
    bit        ok;
    env.test_name = $sformatf("hit_behind_flood_%0d", cap);
    need_table(ZONE_STATEFUL);
    rules.push_back(proto_rule(ProtoTcp));
    rules.push_back(proto_rule(ProtoUdp));
    load_rules(rules, ok);
    if (!ok) return;
    env.write(RegMissCap, cap);
    env.read(RegMissCap, word);
    if (word != cap) env.fail($sformatf("MISS_CAP reads %0d after a write of %0d", word, cap));

    // 24 UDP flows opened from port 0
    flows.delete();
    for (int i = 0; i < 24; i++) flows.push_back(new_flow(0, 0, 0, i));
    open_flows(flows);
    env.model.settle(env.cif.cycle);
    foreach (flows[i])
      if (!established(flows[i])) begin
        env.fail($sformatf("flow %0d not established in the model", i));
        return;
      end
    resolve_all();
    from = env.sb.items[0].size();
    env.model.busy_port[1] = 1;

    // Port 0: 85% hits, 15% SYNs of new flows, a quarter of the SYN steps a
    // run of three. A SYN step of 10.5% gives 1.5 SYNs per step on average.
    while (sent < frames) begin
      if ($urandom_range(0, 999) < 105) begin
        int run = ($urandom_range(0, 3) == 0) ? 3 : 1;
        if (run == 3) runs++;
        repeat (run) begin
          vfw_frame syn = tcp(0, {8'd10, 8'd60, 16'(syns)}, 32'h0a06_0001,
                              16'(1024 + syns % 60000), 16'd80, 8'h02, $urandom(), 0);
          env.send(0, syn);
          wire_time += vfw_wire_millicycles(syn.length());
          syns++;
          sent++;
        end
      end else begin
        int       length = ($urandom_range(0, 9) == 0) ? $urandom_range(61, 1514) : 60;
        vfw_frame f = flows[$urandom_range(0, flows.size() - 1)].data(0, length);
        env.send(0, f);
        wire_time += vfw_wire_millicycles(f.length());
        sent++;
      end
    end

    // Port 1: random-tuple SYNs at line rate for as long as port 0 sends
    // (none with +FLOOD=0, to compare)
    if (plusarg_int("FLOOD", 1) != 0) repeat (int'(wire_time / vfw_wire_millicycles(60)) + 64)
      env.send(1, tcp(1, $urandom(), $urandom(), 16'($urandom()), 16'($urandom()), 8'h02,
                      $urandom(), 0));
    env.drain();
    resolve_all();

    worst = worst_latency(0, from, SRC_CONN, count, mean);
    syn_worst = worst_latency(0, from, SRC_RULE, syn_count, syn_mean);
    $display("LATENCY: hits behind SYNs, %s, MISS_CAP %0d, port 0 hits %0d max %0d mean %0.1f cycles",
             plusarg_int("FLOOD", 1) != 0 ? "SYN flood on port 1" : "port 1 idle", cap, count,
             worst, mean);
    $display("LATENCY: new flows' SYNs on port 0, MISS_CAP %0d, %0d SYNs forwarded (%0d runs of three sent) max %0d mean %0.1f cycles",
             cap, syn_count, runs, syn_worst, syn_mean);
    if (count < frames / 2) env.fail($sformatf("only %0d hits measured", count));
    if (runs == 0) env.fail("no run of three SYNs was sent");
    if (worst > LatencyLimit)
      env.fail($sformatf("hit left %0d cycles after its first beat, limit %0d", worst,
                         LatencyLimit));
    finish_traffic();
    check_occupancy("after the flood");
  endtask

  // ==========================================================================
  // Host copies while one TX port pauses
  // ==========================================================================

  // Every zone bypass with mirror. TX0 pauses between frames for 3,000
  // cycles, and port 1's 1,500-byte frame waits for it. Port 0's 30 frames
  // of 200 bytes go to TX1, which is ready, mirrored or (+PUNT=1) punted as
  // non-IP frames.
  task host_pause();
    bit     punt = plusarg_int("PUNT", 0) != 0;
    int     whole = 0;
    int     decided = 0;
    longint pause_end;
    longint cut[Ports];
    vfw_sb_item held;
    env.test_name = punt ? "host_pause_punt" : "host_pause";
    start_clean();
    zones_all(ZONE_BYPASS, ACT_FORWARD, 1);

    // A bypass zone forwards non-IP frames, so port 0's punts take a
    // stateless zone of their own
    if (punt) begin
      env.set_zone(1, ZONE_STATELESS, ACT_PUNT, 1);
      env.set_zone_defaults(0, 4'd1, 4'd1);
    end
    env.cycles(20);

    env.tx[0].add_pause(env.cif.cycle + 5, 3000);
    pause_end = env.cif.cycle + 5 + 3000;
    env.cycles(10);
    env.send(1, udp(1500, 1));
    while (env.rx[1].idle()) env.cycles(1);
    env.cycles(24);
    for (int i = 0; i < 30; i++)
      env.send(0, punt ? gen.non_ip(200).build(0) : udp(200, 0));
    while (env.cif.cycle < pause_end + 100) env.cycles(1);
    finish_traffic();

    foreach (env.sb.items[0][i]) begin
      vfw_sb_item e = env.sb.items[0][i];
      if (e.decision.action == (punt ? ACT_PUNT : ACT_FORWARD) && e.to_host) decided++;
      if (e.host_seen && !e.host_cut && !e.host_truncated) whole++;
    end
    held = env.sb.items[1][0];
    foreach (cut[p]) env.read_counter(p, CntHostCut, cut[p]);
    $display("HOST: TX0 paused, port 0 %s whole %0d of 30, port 1 copy %s, host_cut %0d and %0d",
             punt ? "punts" : "copies", whole, held.host_seen && !held.host_cut ? "whole" : "not whole",
             cut[0], cut[1]);
    if (decided != 30)
      env.fail($sformatf("the model %s only %0d of port 0's 30 frames", punt ? "punts" : "mirrors",
                         decided));
    if (whole != 30)
      env.fail($sformatf("%0d of port 0's 30 %s arrived whole", whole, punt ? "punts" : "copies"));
    if (!(held.host_seen && !held.host_cut))
      env.fail("port 1's copy did not arrive whole after TX0 resumed");
    foreach (cut[p])
      if (cut[p] != 0) env.fail($sformatf("port %0d host_cut %0d with the host ready", p, cut[p]));
  endtask

  // ==========================================================================
  // Host copies of tail-dropped frames
  // ==========================================================================

  int tx1_beats[$];
  int host_beats[$];
  bit tx1_errors[$];
  bit host_errors[$];

  // Beats and error flag of each frame on TX1 and of each port 0 copy
  task watch_tx1_and_host();
    int tx_count = 0;
    int host_count = 0;
    forever begin
      @(posedge env.cif.clk);
      if (env.tx[1].vif.tvalid === 1'b1 && env.tx[1].vif.tready === 1'b1) begin
        tx_count++;
        if (env.tx[1].vif.tlast === 1'b1) begin
          tx1_beats.push_back(tx_count);
          tx1_errors.push_back(env.tx[1].vif.tuser[0]);
          tx_count = 0;
        end
      end
      if (env.host.vif.tvalid === 1'b1 && env.host.vif.tready === 1'b1) begin
        host_count++;
        if (env.host.vif.tlast === 1'b1) begin
          host_beats.push_back(host_count);
          host_errors.push_back(env.host.vif.tuser[0]);
          host_count = 0;
        end
      end
    end
  endtask

  // Zone 0 bypass with mirror on port 0, zone 1 bypass on port 1, no
  // reserves. Port 1's eight jumbo frames wait for a stopped TX0 and take
  // every page, then port 0 sends six frames of 200 to 1,700 bytes.
  task host_tail_drop();
    bit [31:0] free;
    longint    host_frames;
    longint    host_cut;
    longint    no_buffer;
    env.test_name = "host_tail_drop";
    start_clean();
    env.set_zone(0, ZONE_BYPASS, ACT_FORWARD, 1);
    env.set_zone(1, ZONE_BYPASS, ACT_FORWARD, 0);
    env.set_zone_defaults(0, 4'd0, 4'd0);
    env.set_zone_defaults(1, 4'd1, 4'd1);
    env.write(RegBufReserve0, 32'd0);
    env.write(RegBufReserve1, 32'd0);
    env.sb.port_no_buffer = '{1, 1};
    env.cycles(20);

    env.tx[0].add_pause(env.cif.cycle + 2, 1000000);
    env.cycles(10);
    repeat (8) env.send(1, udp(9212, 1));
    while (!env.rx[1].idle()) env.cycles(1);
    env.cycles(50);
    env.read(RegBufFree, free);
    $display("BUFFER: %0d pages free with TX0 stopped behind eight 9,212-byte frames", free);

    fork
      watch_tx1_and_host();
    join_none
    repeat (6) env.send(0, udp($urandom_range(200, 1700), 0));
    while (!env.rx[0].idle()) env.cycles(1);
    env.cycles(400);
    env.tx[0].pause_left = 0;
    finish_traffic();

    env.read_counter(0, CntHostFrames, host_frames);
    env.read_counter(0, CntHostCut, host_cut);
    env.read_counter(0, DROP_NO_BUFFER, no_buffer);
    $display("HOST: tail drop, port 0 no_buffer %0d, host_frames %0d (6 copies due), host_cut %0d, TX1 frames %0d, copies %0d",
             no_buffer, host_frames, host_cut, tx1_beats.size(), host_beats.size());
    if (no_buffer == 0) env.fail("no frame of port 0 was tail-dropped, so the case was not reached");
    if (host_frames != 6)
      env.fail($sformatf("port 0 host_frames %0d, expected 6 (every mirror copy due)", host_frames));
    if (host_cut != 0)
      env.fail($sformatf("port 0 host_cut %0d, expected 0 (copies end as their TX frames)",
                         host_cut));
    if (tx1_beats.size() != host_beats.size())
      env.fail($sformatf("%0d frames on TX1 but %0d copies on the host", tx1_beats.size(),
                         host_beats.size()));
    foreach (tx1_beats[i])
      if (i < host_beats.size() &&
          (tx1_beats[i] != host_beats[i] || tx1_errors[i] != host_errors[i]))
        env.fail($sformatf("frame %0d: TX1 %0d beats error %0d, copy %0d beats error %0d", i,
                           tx1_beats[i], tx1_errors[i], host_beats[i], host_errors[i]));
  endtask

  // ==========================================================================
  // Bucket choice of inserts against a balls-into-bins model
  // ==========================================================================

  // One fill of the model: keys in batches, each to the bucket with more free
  // ways of two random buckets (one per half), the first on a tie, or with
  // the old rule to the first while it has room. Keys of the batches that
  // start at or above the low band edge are counted, until the high edge.
  function void model_fill(int buckets, int batch, int low_pct, int high_pct, bit less_loaded,
                           output int offered, output int refused, output int first_refusal);
    int free[] = new[buckets];
    int half = buckets / 2;
    int ways = buckets * Ways;
    int used = 0;
    offered       = 0;
    refused       = 0;
    first_refusal = -1;
    foreach (free[b]) free[b] = Ways;
    while (used * 100 < high_pct * ways) begin
      int start = used;
      int lost = 0;
      repeat (batch) begin
        int first = $urandom_range(0, half - 1);
        int second = half + $urandom_range(0, half - 1);
        int target;
        if (less_loaded) target = (free[second] > free[first]) ? second : first;
        else target = (free[first] > 0) ? first : second;
        if (free[target] == 0) begin
          lost++;
          if (first_refusal < 0) first_refusal = used;
        end else begin
          free[target]--;
          used++;
        end
      end
      if (start * 100 >= low_pct * ways) begin
        offered += batch;
        refused += lost;
      end
    end
  endfunction

  // Mean and standard deviation of the refused share over model trials of
  // the given number of fills
  function void model_share(int buckets, int batch, int low_pct, int high_pct, bit less_loaded,
                            int fills, int trials, output real mean, output real sigma,
                            output real first_pct);
    real shares[$];
    real sum = 0.0;
    real squares = 0.0;
    real first_sum = 0.0;
    for (int t = 0; t < trials; t++) begin
      int offered = 0;
      int refused = 0;
      for (int k = 0; k < fills; k++) begin
        int o, r, first;
        model_fill(buckets, batch, low_pct, high_pct, less_loaded, o, r, first);
        offered += o;
        refused += r;
        first_sum += 100.0 * real'(first) / real'(buckets * Ways);
      end
      shares.push_back(real'(refused) / real'(offered));
    end
    foreach (shares[i]) sum += shares[i];
    mean = sum / real'(trials);
    foreach (shares[i]) squares += (shares[i] - mean) ** 2;
    sigma     = $sqrt(squares / real'(trials - 1));
    first_pct = first_sum / real'(trials * fills);
  endfunction

  function vfw_frame random_udp(int port);
    for (int tries = 0; tries < 100; tries++) begin
      vfw_packet pkt = new();
      vfw_frame  f;
      string     key;
      pkt.protocol  = ProtoUdp;
      pkt.src_addr  = {96'h0, 8'($urandom_range(1, 223)), 24'($urandom())};
      pkt.dst_addr  = {96'h0, 8'($urandom_range(1, 223)), 24'($urandom())};
      pkt.src_port  = 16'($urandom_range(1, 65535));
      pkt.dst_port  = 16'($urandom_range(1, 65535));
      pkt.frame_len = 60;
      f   = pkt.build(port);
      key = frame_key(f);
      if (!sweep.conns.exists(key) && !used_key.exists(key)) begin
        used_key[key] = 1;
        return f;
      end
    end
    return null;
  endfunction

  task bucket_choice();
    int      batch = plusarg_int("BATCH", 400);
    int      fills = plusarg_int("FILLS", 1);
    int      low_pct = plusarg_int("BAND_LOW", 60);
    int      high_pct = 80;
    int      trials = plusarg_int("MODEL_TRIALS", 24);
    int      buckets = VfwCfgDefault.buckets;
    int      ways = buckets * Ways;
    int      offered = 0;
    int      refused = 0;
    real     first_sum = 0.0;
    real     share, mean, sigma, first_pct, old_mean, old_sigma, old_first, limit;
    env.test_name = "bucket_choice";

    for (int fill = 0; fill < fills; fill++) begin
      vfw_rule rules[$];
      bit      ok;
      int      occupancy = 0;
      int      first_refusal = -1;
      need_table(ZONE_STATEFUL);
      rules.push_back(proto_rule(ProtoUdp));
      load_rules(rules, ok);
      if (!ok) return;
      check_capacity();
      set_tick(64);
      set_all_timeouts(TimeoutMax);
      set_policy(OVERFLOW_REFUSE);
      env.write(RegEventMask, 32'h0);
      used_key.delete();

      while (occupancy * 100 < high_pct * ways) begin
        int     start = occupancy;
        int     from[Ports];
        int     left_count = 0;
        longint count_before[Ports];
        longint count_after[Ports];
        int     lost;
        foreach (from[p]) begin
          from[p] = env.sb.items[p].size();
          env.read_counter(p, DROP_TABLE_FULL, count_before[p]);
        end
        // Flows 9 cycles apart on alternating ports
        env.rx[0].start_at = env.cif.cycle + 4;
        env.rx[1].start_at = env.cif.cycle + 13;
        for (int i = 0; i < batch; i++) begin
          vfw_frame f = random_udp(i % 2);
          if (f == null) begin
            env.fail("no fresh random tuple found");
            return;
          end
          f.min_period = 18;
          env.send(i % 2, f);
        end
        env.drain(120);
        foreach (from[p]) begin
          resolve_since(p, from[p]);
          env.read_counter(p, DROP_TABLE_FULL, count_after[p]);
          for (int i = from[p]; i < env.sb.items[p].size(); i++)
            if (env.sb.items[p][i].tx_seen) left_count++;
        end
        lost = int'(count_after[0] - count_before[0] + count_after[1] - count_before[1]);
        if (left_count + lost != batch)
          env.fail($sformatf("batch at %0d ways: %0d forwarded and %0d refused of %0d", start,
                             left_count, lost, batch));
        if (lost > 0 && first_refusal < 0) first_refusal = start;
        read_occupancy(occupancy);
        $display("BATCH: fill %0d, %0d to %0d ways, %0d refused as table_full", fill, start,
                 occupancy, lost);
        if (start * 100 >= low_pct * ways) begin
          offered += batch;
          refused += lost;
        end
      end
      first_sum += 100.0 * real'(first_refusal) / real'(ways);
      resolve_all();
      finish_traffic();
      check_occupancy($sformatf("after fill %0d", fill));
    end

    // Model of the rule and of the old rule, run on the testbench's stream
    share = real'(refused) / real'(offered);
    model_share(buckets, batch, low_pct, high_pct, 1, fills, trials, mean, sigma, first_pct);
    model_share(buckets, batch, low_pct, high_pct, 0, fills, trials, old_mean, old_sigma,
                old_first);
    limit = mean + Sigmas * sigma;
    $display("TABLE: bucket choice, %0d buckets, %0d%% to %0d%% of the ways, engine %0d of %0d new keys refused (%0.2f%%), first refusal at %0.1f%%",
             buckets, low_pct, high_pct, refused, offered, 100.0 * share,
             first_sum / real'(fills));
    $display("TABLE: bucket choice, model less loaded %0.2f%% sigma %0.2f%% (first refusal %0.1f%%), first bucket while it has room %0.2f%% sigma %0.2f%% (first refusal %0.1f%%), limit %0.2f%%",
             100.0 * mean, 100.0 * sigma, first_pct, 100.0 * old_mean, 100.0 * old_sigma,
             old_first, 100.0 * limit);
    if (offered == 0) env.fail("no key was offered inside the band");
    if (limit >= old_mean - 3.0 * old_sigma)
      env.fail("the limit does not separate the two rules at this size");
    if (share > limit)
      env.fail($sformatf("%0.2f%% of new keys refused as table_full, model %0.2f%%, limit %0.2f%%",
                         100.0 * share, 100.0 * mean, 100.0 * limit));
  endtask
endclass
