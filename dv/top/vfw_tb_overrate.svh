// ============================================================================
// vfw_tb_overrate.svh : back-to-back frames above line rate
// ============================================================================

class vfw_overrate_tests extends vfw_sweep_tests;
  // Stimulus of the burst, and the hit latency of interface section 12
  localparam int        FlowsPerPort   = 32;
  localparam int        FrameLength    = 60;
  localparam int        FlowPercent    = 80;
  localparam int        NewPercent     = 15;
  localparam bit [11:0] BypassVid      = 12'd20;
  localparam int        BypassZone     = 2;
  localparam int        LineRateFrames = 300;
  localparam int        HitLatency     = 64;

  // Aging variant: divider, SYN timeout and idle SYNs opened before the
  // burst, one every 14 cycles on each port, so that the ACL and the event
  // buffer (a record every 6 cycles) take them all
  localparam int          AgingDivider = 8;
  localparam int unsigned AgingTicks   = 600;
  localparam int          IdleSyns     = 600;
  localparam int          IdlePeriod   = 14;

  // Event types create and delete
  localparam bit [31:0] EventsCreate = 32'h2;
  localparam bit [31:0] EventsDelete = 32'h4;

  vfw_stats_model stats;
  string          variant;
  bit             tx_paced;
  int             burst_cycles;
  int             from[Ports];
  int             burst_end[Ports];
  vfw_frame       idle[$];
  string          idle_keys[$];
  longint         burst_start;
  longint         burst_stop;
  longint         walk_end = -1;

  static function bit owns_overrate(string name);
    return name == "overrate";
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!owns_overrate(name)) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    overrate();
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Frames of the burst
  // ==========================================================================

  // A frame of a random one of the 64 flows, in the direction that enters
  // on this port
  function vfw_frame flow_frame(int port);
    vfw_flow fl = flows[$urandom_range(0, flows.size() - 1)];
    return fl.data(fl.orig_port == port ? 0 : 1, FrameLength);
  endfunction

  // A UDP frame of a new random flow tagged with the bypass VID
  function vfw_frame bypass_frame(int port);
    vfw_packet pkt = new();
    pkt.protocol    = ProtoUdp;
    pkt.tags        = 1;
    pkt.tag_tpid[0] = 16'h8100;
    pkt.tag_vid[0]  = BypassVid;
    pkt.src_addr    = {96'h0, 8'd10, 8'(110 + port), 16'($urandom())};
    pkt.dst_addr    = {96'h0, 8'd10, 8'd210, 16'($urandom())};
    pkt.src_port    = 16'($urandom_range(1024, 65535));
    pkt.dst_port    = 16'($urandom_range(1, 1023));
    pkt.frame_len   = FrameLength;
    return pkt.build(port);
  endfunction

  function vfw_frame burst_frame(int port, output string kind);
    int pick = $urandom_range(0, 99);
    if (pick < FlowPercent) begin
      kind = "flow";
      return flow_frame(port);
    end
    if (pick < FlowPercent + NewPercent) begin
      kind = "new";
      return new_udp(port);
    end
    kind = "bypass";
    return bypass_frame(port);
  endfunction

  // ==========================================================================
  // Set-up
  // ==========================================================================

  // Zone 0 stateful with no-match forward, VLAN 20 of both ports to the
  // bypass zone 2, no rules
  task configure(output bit ok);
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 0, ACT_FORWARD);
    env.set_zone(BypassZone, ZONE_BYPASS);
    for (int p = 0; p < Ports; p++) env.set_vlan(p, 0, 1, BypassVid, 4'(BypassZone));
    stats = new(sweep);
    stats.reset_cycle = env.sb.accept_from - 3;

    env.write(RegEventMask, EventsCreate | EventsDelete);
    stats.event_mask = 4'(EventsCreate | EventsDelete);

    // The tick's phase after the divider is changed is not shown at the
    // ports, so the aging variant does not check record timestamps
    if (variant == "aging") begin
      set_all_timeouts(TimeoutMax);
      set_tick(AgingDivider);
      stats.check_time = 0;
    end
    env.cycles(20);

    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < FlowsPerPort; i++) flows.push_back(new_flow(0, 0, p, i));
    open_flows(flows);
    sweep.settle(env.cif.cycle);
    resolve_all();
    ok = 1;
    foreach (flows[i])
      if (!established(flows[i])) begin
        env.fail($sformatf("flow %0d not established in the model", i));
        ok = 0;
      end
  endtask

  // SYNs left in syn_sent, whose timeout passes while the burst runs, so
  // that aging locks them with descriptors entering in every cycle
  task open_idle();
    longint expire;
    set_timeout(TIMEOUT_SYN, AgingTicks);
    idle.delete();
    idle_keys.delete();
    for (int i = 0; i < IdleSyns; i++) begin
      int       port = i % Ports;
      vfw_frame f = tcp(port, {8'd10, 8'(70 + port), 16'(i)}, 32'h0a48_0001, 16'(30000 + i),
                        16'd80, 8'h02, $urandom(), 0);
      f.min_period = IdlePeriod;
      env.send(port, f);
      idle.push_back(f);
    end
    env.drain(100);
    resolve_all();
    foreach (idle[i]) begin
      idle_keys.push_back(frame_key(idle[i]));
      if (!sweep.conns.exists(idle_keys[i]))
        env.fail($sformatf("idle SYN %0d did not open its connection", i));
    end

    // The first SYN can be aged from here on
    expire = idle[0].first_cycle + longint'(AgingTicks + 1) * AgingDivider;
    if (env.cif.cycle > expire) env.fail("the idle SYNs took longer to send than their timeout");
    while (env.cif.cycle < expire) env.cycles(1);
  endtask

  // A keep commit of an empty fresh build, timed so that its walk starts as
  // the burst does. LOAD_STATUS shows the walk under way once the command
  // has ended with draining set.
  task start_walk(output bit ok);
    vfw_load_status_t st;
    loader.begin_build(1, ok);
    if (!ok) return;
    loader.shadow_to_model();
    env.model.commit_open = 1;
    env.cycles(loader.tag_window);
    loader.command(LOAD_COMMIT, st);
    if (st.result != LOAD_OK) begin
      env.fail($sformatf("COMMIT: LOAD_STATUS result %0d", st.result));
      ok = 0;
    end
    env.model.generation = !env.model.generation;
    env.model.commits_made++;
    loader.commits_seen++;
    loader.build_open = 0;
    env.model.commit_open = 0;
    if (!st.draining) env.fail("the commit walk ended before the burst began");
  endtask

  // The walk has ended when LOAD_STATUS.draining falls
  task poll_walk();
    bit [31:0] word;
    if (walk_end >= 0) return;
    env.read(RegLoadStatus, word);
    if (word[3]) return;
    walk_end = env.cif.cycle;
    env.model.walk_done();
    foreach (loader.member[!loader.live()][s]) loader.member[!loader.live()][s] = 0;
  endtask

  // ==========================================================================
  // Burst and the frames at line rate after it
  // ==========================================================================

  task burst(output int kinds[string]);
    int frames = burst_cycles / 2;
    kinds.delete();
    foreach (from[p]) from[p] = env.sb.items[p].size();

    // Any frame of the burst may find its window full or no page (sections
    // 3.1 and 4.4), and any frame of the lookup path no tracker entry or
    // ACL queue room (section 4.3, classifier_busy). Hits are included,
    // because both ports' misses may hold their MISS_CAP entries.
    sweep.busy_possible = 1;
    sweep.busy_hits     = 1;
    env.sb.port_window_full = '{1, 1};
    env.sb.port_no_buffer   = '{1, 1};
    foreach (env.rx[p]) env.rx[p].line_pacing = 0;

    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) begin
        string    kind;
        vfw_frame f = burst_frame(p, kind);
        if (f == null) begin
          env.fail("no new flow tuple found");
          return;
        end
        f.label = kind;
        kinds[kind]++;
        env.send(p, f);
      end
    while (env.sb.items[0].size() == from[0] || env.sb.items[1].size() == from[1]) env.cycles(1);
    burst_start = env.cif.cycle;
    while (!(env.rx[0].idle() && env.rx[1].idle())) begin
      if (variant == "walk") poll_walk();
      env.cycles(32);
    end
    burst_stop = env.cif.cycle;
    foreach (burst_end[p]) burst_end[p] = env.sb.items[p].size();
    foreach (env.rx[p]) env.rx[p].line_pacing = 1;
  endtask

  // The burst ran with no idle cycle on either port, both ports from the
  // same cycle
  function void check_back_to_back();
    longint first[Ports];
    for (int p = 0; p < Ports; p++) begin
      int gaps = 0;
      first[p] = env.sb.items[p][from[p]].frame.first_cycle;
      for (int i = from[p] + 1; i < burst_end[p]; i++)
        if (env.sb.items[p][i].frame.first_cycle != env.sb.items[p][i-1].frame.first_cycle + 2)
          gaps++;
      $display("OVERRATE: port %0d sent %0d frames of %0d bytes from cycle %0d to %0d, %0d gaps",
               p, burst_end[p] - from[p], FrameLength, first[p],
               env.sb.items[p][burst_end[p] - 1].frame.first_cycle + 1, gaps);
      if (gaps != 0) env.fail($sformatf("port %0d burst had %0d idle gaps", p, gaps));
    end
    if (first[0] != first[1])
      env.fail($sformatf("burst began at cycle %0d on port 0 and %0d on port 1", first[0],
                         first[1]));
  endfunction

  // 300 frames of the flows at line rate, alternating ports, every one
  // forwarded within the hit latency of section 12. The open outcomes of
  // the burst are off for them.
  task line_rate_after(output int left_count, output longint worst);
    int start[Ports];
    sweep.busy_possible = 0;
    sweep.busy_hits     = 0;
    env.sb.port_window_full = '{0, 0};
    env.sb.port_no_buffer   = '{0, 0};
    foreach (start[p]) start[p] = env.sb.items[p].size();
    for (int i = 0; i < LineRateFrames; i++) env.send(i % Ports, flow_frame(i % Ports));
    env.drain(200);
    left_count = 0;
    worst      = 0;
    for (int p = 0; p < Ports; p++)
      for (int i = start[p]; i < env.sb.items[p].size(); i++) begin
        vfw_sb_item e = env.sb.items[p][i];
        if (!(e.tx_seen && !e.tx_truncated && e.decision.source == SRC_CONN)) begin
          env.fail($sformatf("%s after the burst: not forwarded by its connection",
                             e.frame.describe()));
          continue;
        end
        left_count++;
        if (e.tx_cycle - e.frame.first_cycle > worst) worst = e.tx_cycle - e.frame.first_cycle;
      end
    if (worst > HitLatency)
      env.fail($sformatf("hit after the burst left %0d cycles after its first beat, limit %0d",
                         worst, HitLatency));
    env.sb.port_window_full = '{1, 1};
    env.sb.port_no_buffer   = '{1, 1};
  endtask

  // ==========================================================================
  // Accounting
  // ==========================================================================

  // Frames of the burst by kind that did not leave
  function void burst_losses(output int lost[string], output int hits_left);
    lost.delete();
    hits_left = 0;
    for (int p = 0; p < Ports; p++)
      for (int i = from[p]; i < burst_end[p]; i++) begin
        vfw_sb_item e = env.sb.items[p][i];
        if (e.tx_seen && !e.tx_truncated) begin
          if (e.frame.label == "flow") hits_left++;
          continue;
        end
        lost[e.frame.label]++;
      end
  endfunction

  // A create left open by the burst was made when its frame left. One whose
  // frame did not leave was refused at the window or by classifier_busy,
  // which leave no connection, unless its port tail-dropped frames, whose
  // insert the specification leaves open.
  function void resolve_creates(longint no_buffer[Ports]);
    for (int i = stats.expected.size() - 1; i >= 0; i--) begin
      vfw_sb_item item;
      if (stats.expected[i].kind != StatsEventCreate || !stats.expected[i].optional) continue;
      item = stats.item_of(env.sb, stats.expected[i].frame);
      if (item == null) continue;
      if (item.tx_seen || item.host_seen) stats.expected[i].optional = 0;
      else if (no_buffer[item.frame.port] == 0) stats.expected.delete(i);
    end
  endfunction

  // OCCUPANCY against the model. On a port that tail-dropped frames, a new
  // flow whose frame did not leave may still hold its connection, because
  // the specification does not say whether a tail-dropped first frame
  // keeps its insert.
  task check_ways(longint no_buffer[Ports]);
    int wanted = expected_occupancy();
    int extra = 0;
    int ways;
    foreach (sweep.open_create[key]) begin
      vfw_frame f = sweep.open_create[key];
      if (no_buffer[f.port] != 0 && !left(f)) extra += sweep.open_create_ipv6[key] ? 2 : 1;
    end
    if (extra == 0) begin
      check_occupancy("after the burst");
      return;
    end
    read_occupancy(ways);
    $display("OCCUPANCY: after the burst %0d ways, model %0d and up to %0d of tail-dropped frames",
             ways, wanted, extra);
    if (ways < wanted || ways > wanted + extra)
      env.fail($sformatf("OCCUPANCY %0d after the burst, the model holds %0d to %0d ways", ways,
                         wanted, wanted + extra));
  endtask

  // Every delete record the sweeper model accepted is expected as it came,
  // since that model checks its key, reason and time
  function void expect_deletes();
    foreach (env.sb.event_frames[r]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[r]);
      if (got.kind != StatsEventDelete) continue;
      got.made_from = 0;
      stats.expected.push_back(got);
    end
  endfunction

  // Records received against the model. A record may be dropped for a full
  // event buffer, so the received ones must each match an expectation, and
  // those received and dropped together must cover every required one.
  task check_records(longint no_buffer[Ports]);
    bit [31:0] drops;
    int        required;
    int        open;
    int        errors;
    resolve_creates(no_buffer);
    expect_deletes();
    stats.count_expected(required, open);
    env.read(SweepRegEventDrops, drops);
    $display("OVERRATE: event records %0d received, %0d required, %0d open, EVENT_DROPS %0d",
             env.sb.event_frames.size(), required, open, drops);
    if (env.sb.event_frames.size() + int'(drops) < required ||
        env.sb.event_frames.size() + int'(drops) > required + open)
      env.fail($sformatf("%0d records received and %0d dropped, the model made %0d to %0d",
                         env.sb.event_frames.size(), drops, required, required + open));
    if (drops != 0)
      foreach (stats.expected[i]) begin
        stats.expected[i].optional = 1;
        stats.expected[i].frame    = null;
      end
    errors = stats.check_events(env.sb, "overrate");
    if (errors != 0) env.fail($sformatf("%0d event records differ from the model", errors));
  endtask

  // Idle SYNs deleted with a record once their timeout has passed, within
  // the sweeper's pass. Returns how many of them were deleted while the
  // burst ran.
  task wait_idle_deletes(output int during_burst);
    longint limit = aging_limit(AgingTicks);
    longint start = env.cif.cycle;
    bit [31:0] drops;
    int        missing;
    forever begin
      missing = 0;
      foreach (idle_keys[i]) if (sweep.conns.exists(idle_keys[i])) missing++;
      if (missing == 0 || env.cif.cycle - start > limit) break;
      env.cycles(256);
    end
    during_burst = 0;
    foreach (sweep.deleted[i])
      if (sweep.deleted[i].cycle >= burst_start && sweep.deleted[i].cycle <= burst_stop)
        during_burst++;
    env.read(SweepRegEventDrops, drops);
    $display("OVERRATE: %0d idle SYNs, %0d deleted with a record, %0d of them while the burst ran, %0d left, EVENT_DROPS %0d",
             idle_keys.size(), idle_keys.size() - missing, during_burst, missing, drops);
    if (missing > int'(drops))
      env.fail($sformatf("%0d idle SYNs not deleted within %0d cycles", missing, limit));

    // A delete whose record was dropped is past its bound, so the model
    // lets it go and OCCUPANCY shows whether it was made
    else foreach (idle_keys[i]) if (sweep.conns.exists(idle_keys[i])) sweep.forget(idle_keys[i]);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  // Section 2.2 allows a descriptor in every cycle, and the lookup path's
  // wait bounds of sections 7.10 and 11 hold at line rate only. Both ports
  // send 60-byte frames with no idle cycle for BURST_CYCLES cycles: 80%
  // frames of 64 UDP flows opened before, 15% UDP frames of new flows of
  // the stateful zone and 5% of new flows tagged into the bypass zone. The
  // TX MACs are ready in every cycle (+TX_PACED=1: at line rate, so that
  // the windows fill). +SWEEP=walk starts a keep commit's walk as the burst
  // begins, and +SWEEP=aging lets 600 idle SYNs time out while it runs.
  //
  // Every engine assertion must hold, and every frame must be answered
  // once. The ports show no drop reason per frame, so each port's counters
  // are held to the reasons the model leaves open for its frames (window
  // full, no page, classifier_busy, table_full) with every frame counted
  // once. Creates, OCCUPANCY and the traffic counters follow the model, and
  // 300 frames of the flows at line rate afterwards must all be forwarded.
  task overrate();
    bit     ok;
    int     kinds[string];
    int     lost[string];
    int     hits_left;
    int     after_left;
    longint after_worst;
    int     aged_in_burst;
    longint counts[Ports][SbBuckets];
    longint no_buffer[Ports];

    variant      = "none";
    void'($value$plusargs("SWEEP=%s", variant));
    tx_paced     = plusarg_int("TX_PACED", 0) != 0;
    burst_cycles = plusarg_int("BURST_CYCLES", 3000);
    env.test_name = {"overrate", variant == "none" ? "" : {"_", variant}, tx_paced ? "_paced" : ""};
    if (!(variant inside {"none", "walk", "aging"})) begin
      env.fail({"no variant ", variant});
      return;
    end

    configure(ok);
    if (!ok) return;
    if (variant == "aging") open_idle();
    if (!tx_paced) foreach (env.tx[p]) env.tx[p].line_pacing = 0;
    if (variant == "walk") begin
      start_walk(ok);
      if (!ok) return;
    end

    burst(kinds);
    env.drain(200);
    check_back_to_back();
    line_rate_after(after_left, after_worst);

    if (variant == "walk") begin
      while (walk_end < 0 && env.cif.cycle - burst_start < 400000) begin
        poll_walk();
        env.cycles(64);
      end
      if (walk_end < 0) env.fail("the commit walk did not end");
      else $display("OVERRATE: commit walk from cycle %0d or earlier to %0d, burst %0d to %0d",
                    burst_start, walk_end, burst_start, burst_stop);
      if (walk_end >= 0 && walk_end < burst_start + burst_cycles / 2)
        env.fail("the commit walk ended in the first half of the burst");
    end
    if (variant == "aging") wait_idle_deletes(aged_in_burst);

    sweep.settle(env.cif.cycle);
    finish_traffic();
    for (int p = 0; p < Ports; p++) begin
      for (int b = 1; b <= DROP_ZONE_DEFAULT; b++) env.read_counter(p, b, counts[p][b]);
      no_buffer[p] = counts[p][DROP_NO_BUFFER];
    end
    check_records(no_buffer);
    check_ways(no_buffer);

    burst_losses(lost, hits_left);
    foreach (kinds[k])
      $display("OVERRATE: %s frames %0d, not forwarded %0d", k, kinds[k],
               lost.exists(k) ? lost[k] : 0);
    for (int p = 0; p < Ports; p++)
      $display("OVERRATE: port %0d window_full %0d no_buffer %0d classifier_busy %0d table_full %0d",
               p, counts[p][DROP_WINDOW_FULL], counts[p][DROP_NO_BUFFER],
               counts[p][DROP_CLASSIFIER_BUSY], counts[p][DROP_TABLE_FULL]);
    $display("OVERRATE: %0d of %0d frames at line rate after the burst forwarded, latency at most %0d cycles",
             after_left, LineRateFrames, after_worst);
    if (variant == "aging" && aged_in_burst == 0)
      env.fail("no idle SYN was deleted while the burst ran");
    env.sb.report_latency();
  endtask
endclass
