// ============================================================================
// vfw_tb_stale_walk.svh : walks over copies newer than the table image
// ============================================================================

class vfw_stale_walk_tests extends vfw_reopen_restart_tests;
  typedef enum int {
    STALE_REVALIDATE,
    STALE_KEEP_RETIRE,
    STALE_KEEP_MEMBER
  } stale_mode_e;

  // Hosts, zone and the stateless key: A port 1000 on RX port 0, B port
  // 3000 on RX port 1
  localparam int        StaleZone        = 1;
  localparam bit [31:0] StaleHostA       = 32'h0a01_0001;
  localparam bit [31:0] StaleHostB       = 32'h0a02_0001;
  localparam bit [15:0] StaleAPort       = 16'd1000;
  localparam bit [15:0] StaleBPort       = 16'd3000;
  localparam int        StaleForward     = 40;
  localparam int        StaleReply       = 41;
  localparam int        StaleOther       = 42;
  localparam bit [3:0]  StaleEventMask   = 4'hE;

  // The stateful connection: client A port 40000, server B port 80
  localparam bit [15:0] AliasClientPort  = 16'd40000;
  localparam bit [15:0] AliasServerPort  = 16'd80;
  localparam int        AliasOpenRule    = 60;
  localparam int        AliasNextRule    = 61;
  localparam int        AliasPayload     = 8900;
  localparam int        AliasHeaders     = 14 + 20 + 20;

  // The stateful connection's frames alternate sides every StalePitch
  // cycles, each port just under line rate with frames of StaleBeats beats,
  // so that one always waits for its last beat. A last frame is cut to end
  // at a chosen cycle and is then never shorter than StaleBeats - StalePitch
  // + 1 beats. A stateless frame waits for no last beat, so the stateless
  // key's 64-byte frames alternate sides every StaleShortPitch cycles.
  localparam int        StaleBeats       = 280;
  localparam int        StalePitch       = 208;
  localparam int        StaleShortPitch  = 4;
  // Past the walk's order the key need not stay held, and B's frames are
  // each looked up again after a revalidating order, so a held stream
  // thins out StaleThinAfter cycles after the calibration record
  localparam int        StaleThinAfter   = 64;
  localparam int        StaleThinPitch   = 64;

  // Cycles from B's first beat to the planned flip, and of a held stream
  // past the walk's end
  localparam int        StaleFlipAt      = 150;
  localparam int        StaleLead        = 64;
  localparam int        StaleIdle        = 2000;
  localparam int        StaleHeldAfter   = 3 * StalePitch;

  // Swept last beats. The stateless cases count from the order time of
  // their held case, the stateful ones from the calibration record.
  localparam int        StaleSweeps      = 33;
  localparam int        StaleSweepFrom   = -112;
  localparam int        StaleSweepStep   = 4;
  localparam int        StaleKeepSweeps  = 33;
  localparam int        StaleKeepFrom    = -48;
  localparam int        StaleKeepStep    = 2;
  localparam int        AliasSweeps      = 33;
  localparam int        AliasSweepFrom   = -120;
  localparam int        AliasSweepStep   = 4;

  // Shared with the branches of a fork, so class members
  longint    stop_at;
  longint    thin_from;
  bit        case_ok;
  longint    walk_end;
  longint    drained_at;
  bit        stream_running;
  bit        stream_missed;
  bit        stream_tcp;
  vfw_frame  stream_frames[$];
  longint    stream_planned[$];
  vfw_conn   alias_conn;
  bit        alias_generation[3];
  longint    alias_writes[2];
  longint    alias_planned;

  // Sequence numbers of the stateful connection's retransmissions
  bit [31:0] alias_isn[2];
  bit [31:0] alias_seq[2];
  bit [31:0] alias_ack[2];

  // From the COMMIT write: LOAD_STATUS showing the commit done, the
  // calibration key's delete record, and the first of B's frames that met
  // the walk's order in the held case
  longint    flip_time;
  longint    reach_time;
  longint    order_time;

  int        serial;
  int        checked_copies;

  static function bit owns_stale(string name);
    return name inside {"stale_decision", "stale_alias"};
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!owns_stale(name)) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    fork
      watch_host();
      watch_commit();
    join_none
    case (name)
      "stale_decision": stale_decision();
      "stale_alias":    stale_alias();
      default:          ;
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Frames and rules
  // ==========================================================================

  function vfw_frame stale_datagram(bit from_b, int bytes);
    vfw_packet pkt = new();
    pkt.protocol  = ProtoUdp;
    pkt.src_addr  = {96'h0, from_b ? StaleHostB : StaleHostA};
    pkt.dst_addr  = {96'h0, from_b ? StaleHostA : StaleHostB};
    pkt.src_port  = from_b ? StaleBPort : StaleAPort;
    pkt.dst_port  = from_b ? StaleAPort : StaleBPort;
    pkt.ident     = 16'(serial++);
    pkt.frame_len = bytes;
    return pkt.build(from_b ? 1 : 0);
  endfunction

  function vfw_frame alias_segment(bit from_b, byte unsigned flags, bit [31:0] seq,
                                   bit [31:0] ack, int payload);
    vfw_packet pkt = new();
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = {96'h0, from_b ? StaleHostB : StaleHostA};
    pkt.dst_addr  = {96'h0, from_b ? StaleHostA : StaleHostB};
    pkt.src_port  = from_b ? AliasServerPort : AliasClientPort;
    pkt.dst_port  = from_b ? AliasClientPort : AliasServerPort;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.payload   = payload;
    pkt.ident     = 16'(serial++);
    return pkt.build(from_b ? 1 : 0);
  endfunction

  function vfw_frame stream_frame(bit from_b, int bytes);
    if (!stream_tcp) return stale_datagram(from_b, bytes);
    return alias_segment(from_b, 8'h10, alias_seq[from_b], alias_ack[from_b],
                         bytes - AliasHeaders);
  endfunction

  // UDP from one port to another, forwarded
  function vfw_rule udp_rule(bit [15:0] sport, bit [15:0] dport, bit mirror);
    vfw_rule r = protocol_rule(ProtoUdp, ACT_FORWARD, dport, dport);
    r.sport_lo = sport;
    r.sport_hi = sport;
    r.mirror   = mirror;
    return r;
  endfunction

  function vfw_rule server_rule();
    return protocol_rule(ProtoTcp, ACT_FORWARD, AliasServerPort, AliasServerPort);
  endfunction

  // ==========================================================================
  // Traffic of the key through a commit
  // ==========================================================================

  // Side first_b starts at start. With stop_at below zero the stream runs
  // until streaming is cleared. Otherwise its last frame ends at stop_at,
  // which may be set while the stream runs.
  task key_stream(longint start, bit first_b);
    stream_running = 1;
    if (stream_tcp)
      fork
        port_stream(first_b, start);
        port_stream(!first_b, start + StalePitch);
      join
    else short_stream(start, first_b);
    while (!(env.rx[0].queue.size() == 0 && env.rx[1].queue.size() == 0)) env.cycles(1);
    stream_missed  = (stop_at >= 0 && stream_last_beat() != stop_at);
    stream_running = 0;
  endtask

  // Long frames of one side, each port every 2 x StalePitch cycles
  task port_stream(bit from_b, longint at);
    forever begin
      vfw_frame f;
      int       beats = StaleBeats;
      bit       last = 0;
      wait_cycle(at - 4);
      if (!streaming) break;
      if (stop_at >= 0 && stop_at - at + 1 <= StaleBeats) begin
        if (stop_at - at + 1 <= StaleBeats - StalePitch) break;
        beats = int'(stop_at - at + 1);
        last  = 1;
      end
      f = stream_frame(from_b, 32 * beats);
      stream_frames.push_back(f);
      stream_planned.push_back(at);
      send_at(f, at);
      if (last) break;
      at += 2 * StalePitch;
    end
  endtask

  // 64-byte frames of alternate sides. The last one starts later than its
  // slot, which keeps its port within line rate.
  task short_stream(longint start, bit first_b);
    longint at = start;
    bit     from_b = first_b;
    forever begin
      vfw_frame f;
      bit       last = 0;
      wait_cycle(at - 4);
      if (!streaming) break;
      if (stop_at >= 0 && stop_at - 1 < at + StaleShortPitch) begin
        if (stop_at - 1 < at) break;
        at   = stop_at - 1;
        last = 1;
        wait_cycle(at - 4);
      end
      f = stream_frame(from_b, 64);
      stream_frames.push_back(f);
      stream_planned.push_back(at);
      send_at(f, at);
      if (last) break;
      at += (thin_from >= 0 && at >= thin_from) ? StaleThinPitch : StaleShortPitch;
      from_b = !from_b;
    end
  endtask

  function longint last_beat_of(vfw_frame f);
    return f.first_cycle + f.beats() - 1;
  endfunction

  function longint stream_last_beat();
    longint last = -1;
    foreach (stream_frames[i])
      if (last_beat_of(stream_frames[i]) > last) last = last_beat_of(stream_frames[i]);
    return last;
  endfunction

  // ==========================================================================
  // Builds and commits
  // ==========================================================================

  // loader.commit, which also stops the stream before the model takes the
  // walk as ended when stop_first is set. The model takes a doomed
  // connection as deleted at the walk's end, while frames in flight may
  // still hold it, so a frame that starts after the walk's end but before
  // the model knows it must be decided as during the walk.
  task commit_stopping(output bit ok, input bit stop_first = 1);
    vfw_load_status_t st;
    bit               shadow = !loader.live();
    loader.shadow_to_model();
    env.model.commit_open = 1;
    if (env.model.revalidate) env.model.revalidate_all(shadow);
    loader.commit_lo = env.cif.cycle;
    env.cycles(loader.tag_window);
    loader.command(LOAD_COMMIT, st);
    ok = (st.result == LOAD_OK);
    if (!ok) env.fail($sformatf("COMMIT: LOAD_STATUS result %0d", st.result));
    loader.commit_hi = env.cif.cycle;
    if (ok) begin
      env.model.generation = shadow;
      env.model.commits_made++;
      loader.commits_seen++;
    end
    env.model.commit_open = 0;
    loader.build_open     = 0;
    if (!ok) begin
      streaming = 0;
      return;
    end

    loader.poll(st, 1);
    drained_at = env.cif.cycle;
    if (st.result != LOAD_OK || st.in_force != shadow || st.build_open ||
        st.commits != loader.commits_seen) begin
      env.fail($sformatf("after COMMIT: result %0d in force %0d build open %0d commits %0d of %0d",
                         st.result, st.in_force, st.build_open, st.commits, loader.commits_seen));
      ok = 0;
    end
    if (stop_first) begin
      streaming = 0;
      while (stream_running) env.cycles(1);
    end
    env.model.walk_done();
    foreach (loader.member[!shadow][s]) loader.member[!shadow][s] = 0;
    loader.check_free();
  endtask

  // With no AXI4-Lite delay, so that the time from the COMMIT write to
  // LOAD_STATUS showing it done is measured to one poll
  task timed_commit(output bit ok);
    env.axil.max_delay = 0;
    commit_written     = -1;
    commit_stopping(ok);
    env.axil.max_delay = 3;
    if (ok) flip_time = loader.commit_hi - commit_written;
  endtask

  task open_build(string what, output bit ok);
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(0, ok);
    if (!ok) env.fail($sformatf("%s: edit build not opened", what));
  endtask

  // ==========================================================================
  // Checks and reports
  // ==========================================================================

  function void check_plan(string what, longint commit_planned);
    foreach (stream_frames[i]) if (stream_frames[i].first_cycle != stream_planned[i])
      env.fail($sformatf("%s: frame %0d first beat at %0d, planned %0d", what, i,
                         stream_frames[i].first_cycle, stream_planned[i]));
    if (commit_written != commit_planned)
      env.fail($sformatf("%s: COMMIT written at %0d, planned %0d", what, commit_written,
                         commit_planned));
    if (stream_missed) env.fail($sformatf("%s: the last beat is not at the planned cycle", what));
  endfunction

  // A whole host copy of f with the given fields
  function void expect_fields(vfw_frame f, vfw_source_e source, int rule, bit rule_valid,
                              bit generation, string what);
    vfw_restart_copy_t copy;
    if (!copy_of(f, f.first_cycle, copy)) begin
      env.fail($sformatf("%s: no host copy", what));
      return;
    end
    checked_copies++;
    if (copy.length != f.length() || copy.user[9:7] != 3'(source) ||
        copy.user[20] !== rule_valid || (rule_valid && copy.user[19:10] != 10'(rule)) ||
        copy.user[21] !== generation)
      env.fail($sformatf("%s: host copy of %0d bytes source %0d rule %0d valid %0d generation %0d, expected %0d bytes source %0d rule %0d valid %0d generation %0d",
                         what, copy.length, copy.user[9:7], copy.user[19:10], copy.user[20],
                         copy.user[21], f.length(), source, rule, rule_valid, generation));
  endfunction

  // A keep walk's order to a copy that frames held when the walk reached
  // it leaves B's decision, which the walk did not read, as it was with the
  // new generation (interface section 8.2)
  function void expect_kept(vfw_frame f, bit generation, string what);
    vfw_sb_item e = item_of(f);
    if (e == null || !e.tx_seen) begin
      env.fail($sformatf("%s: %s did not leave", what, f.describe()));
      return;
    end
    if (e.decision.source != SRC_RULE || !e.decision.rule_valid ||
        e.decision.rule != StaleReply || e.decision.generation != generation)
      env.fail($sformatf("%s: the model decides source %s rule %0d valid %0d generation %0d",
                         what, e.decision.source.name(), e.decision.rule,
                         e.decision.rule_valid, e.decision.generation));
    expect_fields(f, SRC_RULE, StaleReply, 1, generation, what);
  endfunction

  // The same, or retired by a walk that read B's decision (the key quiet
  // when the walk reached it)
  function void expect_kept_or_retired(vfw_frame f, bit generation, string what);
    vfw_sb_item        e = item_of(f);
    vfw_restart_copy_t copy;
    if (e == null || !e.tx_seen || !copy_of(f, f.first_cycle, copy)) begin
      env.fail($sformatf("%s: %s did not leave with a host copy", what, f.describe()));
      return;
    end
    checked_copies++;
    if (copy.user[21] !== generation ||
        !((copy.user[9:7] == 3'(SRC_RULE) && copy.user[20] === 1'b1 &&
           copy.user[19:10] == 10'(StaleReply)) ||
          (copy.user[9:7] == 3'(SRC_DEFAULT) && copy.user[20] === 1'b0)))
      env.fail($sformatf("%s: host copy source %0d rule %0d valid %0d generation %0d, expected slot %0d or retired, generation %0d",
                         what, copy.user[9:7], copy.user[19:10], copy.user[20], copy.user[21],
                         StaleReply, generation));
  endfunction

  // A deny record is raised only for a frame that the ACL denied, so the
  // open deny expectations of frames that left are dropped before the
  // records are compared. Otherwise a record could be matched to one of
  // them and leave the expectation of the frame that raised it unmatched.
  function void drop_open_denies();
    for (int i = stats.expected.size() - 1; i >= 0; i--) begin
      vfw_tb_event e = stats.expected[i];
      vfw_sb_item  item;
      if (e.kind != StatsEventDeny || !e.optional) continue;
      item = stats.item_of(env.sb, e.frame);
      if (item != null && (item.tx_seen || item.host_seen)) stats.expected.delete(i);
    end
  endfunction

  // Delete records of a key from a cycle on
  function void key_deletes(string key, longint from, ref vfw_tb_event found[$]);
    found.delete();
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      bit [63:0]   word[6];
      for (int w = 0; w < 6; w++) word[w] = env.sb.event_word(env.sb.event_frames[i], w);
      if (got.kind == StatsEventDelete && got.seen_at >= from && sweep.record_key(word) == key)
        found.push_back(got);
    end
  endfunction

  // Every frame of the stream with its outcome, with +FRAMES=1
  function void print_frames(string what, longint origin);
    if (plusarg_int("FRAMES", 0) == 0) return;
    foreach (stream_frames[i]) begin
      vfw_sb_item        e = item_of(stream_frames[i]);
      vfw_restart_copy_t copy;
      string             copied = "no copy";
      if (e == null) continue;
      if (copy_of(stream_frames[i], stream_frames[i].first_cycle, copy))
        copied = $sformatf("copy source %0d rule %0d generation %0d at %0d", copy.user[9:7],
                           copy.user[19:10], copy.user[21], copy.cycle - origin);
      $display("FRAME: %s: %0d id %0d port %0d beats %0d to %0d: %s %s, %0d open, left %0d after %0d, %s",
               what, i, stream_frames[i].id, stream_frames[i].port, stream_frames[i].first_cycle - origin,
               last_beat_of(stream_frames[i]) - origin, e.decision.action.name(),
               e.decision.reason.name(), e.alts.size(), e.tx_seen,
               e.tx_seen ? e.tx_cycle - stream_frames[i].first_cycle : -1, copied);
    end
  endfunction

  // ==========================================================================
  // Stateless direction decided just before the commit (7.7, 7.8, 8.2)
  // ==========================================================================

  // The key with A's decision only, made with nothing else in flight
  task open_key();
    vfw_frame f = stale_datagram(0, 64);
    string    key;
    send_spaced(f, 200);
    env.drain(200);
    key = frame_key(f);
    if (!sweep.conns.exists(key) || !sweep.conns[key].stateless) begin
      env.fail("A's first frame made no stateless entry in the model");
      return;
    end
    stats.created(key, sweep.conns[key], f.port, f.first_cycle);
  endtask

  // B opens the key, so that B is its originator, and a revalidating
  // commit that removes slot 41 deletes it. Its record shows when the
  // walk of that build reaches the key's bucket.
  task calibrate(output bit ok);
    vfw_frame f = stale_datagram(1, 64);
    string    key;
    vfw_conn  held;
    longint   from;
    longint   deleted_at;
    send_spaced(f, 200);
    env.drain(200);
    key = frame_key(f);
    ok  = sweep.conns.exists(key);
    if (!ok) begin
      env.fail("calibration: B's first frame made no entry in the model");
      return;
    end
    held = sweep.conns[key];
    stats.created(key, held, f.port, f.first_cycle);
    set_policy(OVERFLOW_REFUSE, 1);
    open_build("calibration", ok);
    if (ok) loader.remove(StaleReply, ok);
    if (!ok) return;
    from = env.cif.cycle;
    timed_commit(ok);
    if (!ok) return;
    env.drain(200);
    deleted_at = first_delete(key, from);
    if (sweep.conns.exists(key)) env.fail("calibration: the model keeps the key");
    stats.deleted(held, StatsDeleteRevalidate, from);
    if (deleted_at < 0) begin
      env.fail("calibration: no delete record of the key that B opened");
      ok = 0;
      return;
    end
    reach_time = deleted_at - commit_written;
    $display("STALE: calibration: COMMIT done %0d cycles after its write, the key's delete record %0d cycles after it",
             flip_time, reach_time);
  endtask

  // Slot 41 back, by a revalidating commit with nothing in flight
  task restore_reply(output bit ok);
    set_policy(OVERFLOW_REFUSE, 1);
    open_build("restore", ok);
    if (ok) add_rule(StaleReply, udp_rule(StaleBPort, StaleAPort, 1), ok);
    if (ok) timed_commit(ok);
    if (!ok) env.fail("slot 41 not restored");
  endtask

  // One case, with its build open. B's first frame starts StaleFlipAt
  // cycles before the planned flip, and the key's frames run from it past
  // the walk's end (held) or until a last beat stop_from_write cycles after
  // the COMMIT write. In a held case the change of B's outcomes shows when
  // the walk's order reached the copy. After the walk and StaleIdle cycles,
  // B and then A send a frame with the zone mirrored.
  task stale_case(stale_mode_e mode, bit held, longint stop_from_write, string what,
                  output bit ok);
    string      key = frame_key(stale_datagram(0, 64));
    int         commit_at = StaleFlipAt - int'(flip_time);
    longint     start;
    longint     planned_write;
    bit         old_generation = sweep.generation;
    bit         new_generation = !sweep.generation;
    vfw_frame   first_b;
    vfw_frame   probe_a, probe_b;
    vfw_sb_item first_item;
    int         unmet = 0;
    int         met_count = 0;
    longint     last_unmet = -1;
    longint     first_met = -1;

    start         = env.cif.cycle + StaleLead + loader.tag_window + RestartWriteEdges - commit_at;
    planned_write = start + commit_at;
    stream_frames.delete();
    stream_planned.delete();
    stream_tcp     = 0;
    stop_at        = held ? -1 : planned_write + stop_from_write;
    thin_from      = held ? planned_write + reach_time + StaleThinAfter : -1;
    commit_written     = -1;
    env.axil.max_delay = 0;
    streaming          = 1;
    fork
      key_stream(start, 1);
      begin
        wait_cycle(start + commit_at - loader.tag_window - RestartWriteEdges);
        commit_stopping(case_ok, 0);
        walk_end = env.cif.cycle;
        if (held) env.cycles(StaleHeldAfter);
        streaming = 0;
        while (stream_running) env.cycles(1);
      end
    join
    ok = case_ok;
    env.axil.max_delay = 3;
    if (ok) flip_time = loader.commit_hi - commit_written;
    env.drain(200);
    env.cycles(StaleIdle);

    // Probes, mirrored by the zone so that their copies show the decision
    env.set_zone(StaleZone, ZONE_STATELESS, ACT_DROP, 1, ACT_DROP);
    env.cycles(40);
    probe_b = stale_datagram(1, 64);
    send_spaced(probe_b, 200);
    probe_a = stale_datagram(0, 64);
    send_spaced(probe_a, 200);
    env.drain(200);
    env.set_zone(StaleZone, ZONE_STATELESS, ACT_DROP, 0, ACT_DROP);
    env.cycles(40);
    check_plan(what, planned_write);
    if (!ok) return;
    first_b = stream_frames[0];

    // A revalidating order takes B's decision away, so that B's frames are
    // dropped from it on, and a keeping order gives B's copies the new
    // generation
    foreach (stream_frames[i]) begin
      vfw_frame          f = stream_frames[i];
      vfw_sb_item        e = item_of(f);
      vfw_restart_copy_t copy;
      bit                met;
      if (f.port != 1 || e == null || i == 0) continue;
      if (mode == STALE_REVALIDATE) met = !e.tx_seen;
      else if (copy_of(f, f.first_cycle, copy)) met = (copy.user[21] === new_generation);
      else continue;
      if (!met) begin
        unmet++;
        if (f.first_cycle > last_unmet) last_unmet = f.first_cycle;
      end else begin
        met_count++;
        if (first_met < 0 || f.first_cycle < first_met) first_met = f.first_cycle;
      end
    end
    $display("STALE: %s: from the COMMIT write, B's first beat %0d, done %0d, walk ended %0d, last beat %0d (%0d frames)",
             what, start - commit_written, loader.commit_hi - commit_written,
             walk_end - commit_written, stream_last_beat() - commit_written, stream_frames.size());
    print_frames(what, commit_written + reach_time);
    if (held) begin
      int late[Ports] = '{0, 0};
      $display("STALE: %s: B's later frames %0d before the order (last first beat %0d) and %0d after it (first first beat %0d), from the calibration record",
               what, unmet, last_unmet < 0 ? 0 : last_unmet - commit_written - reach_time,
               met_count, first_met < 0 ? 0 : first_met - commit_written - reach_time);
      if (first_met < 0 || last_unmet < 0 || last_unmet > first_met)
        env.fail($sformatf("%s: no change of B's frames at the walk's order", what));
      else order_time = first_met - commit_written;

      // Frames that start once LOAD_STATUS shows the walk ended
      foreach (stream_frames[i]) begin
        vfw_frame f = stream_frames[i];
        if (f.first_cycle <= walk_end) continue;
        late[f.port]++;
        if (f.port == 0)
          expect_item(f, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, ", A after the walk's end"});
        else if (mode == STALE_REVALIDATE)
          expect_item(f, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {what, ", B after the walk's end"});
        else expect_kept(f, new_generation, {what, ", B after the walk's end"});
      end
      if (late[0] == 0 || late[1] == 0)
        env.fail($sformatf("%s: %0d frames of A and %0d of B after the walk's end", what,
                           late[0], late[1]));
    end

    // B's first frame took the old generation, which stored its decision
    first_item = item_of(first_b);
    if (loader.commit_hi <= first_b.first_cycle)
      env.fail($sformatf("%s: LOAD_STATUS showed the commit done before B's first beat", what));
    if (first_item == null || !first_item.tx_seen)
      env.fail($sformatf("%s: B's first frame did not leave, so it did not take the old generation",
                         what));
    else expect_fields(first_b, SRC_RULE, StaleReply, 1, old_generation,
                       {what, ", B's first frame"});

    // After the walk
    case (mode)
      STALE_REVALIDATE: begin
        expect_item(probe_b, ACT_DROP, DROP_ACL_DENY, SRC_DEFAULT, {what, ", B after the walk"});
        if (sweep.conns.exists(key) && sweep.conns[key].has_decision[1])
          env.fail($sformatf("%s: the model keeps B's decision", what));
      end
      STALE_KEEP_RETIRE: begin
        vfw_restart_copy_t copy;
        string             outcome = "retired, so the walk read it";
        if (held) expect_kept(probe_b, new_generation, {what, ", B after the walk"});
        else expect_kept_or_retired(probe_b, new_generation, {what, ", B after the walk"});
        if (copy_of(probe_b, probe_b.first_cycle, copy)) begin
          if (copy.user[20] === 1'b1) outcome = "kept, so the walk met it held";
          $display("STALE: %s: B's decision after the walk %s", what, outcome);
        end
      end
      default: begin
        expect_item(probe_b, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, ", B after the walk"});
        expect_fields(probe_b, SRC_RULE, StaleReply, 1, new_generation,
                      {what, ", B after the walk"});
      end
    endcase
    expect_item(probe_a, ACT_FORWARD, DROP_NONE, SRC_RULE, {what, ", A after the walk"});
    expect_fields(probe_a, SRC_RULE, StaleForward, 1, new_generation, {what, ", A after the walk"});

    // Before the next ADD clears a pair
    check_rule_pairs(what, '{StaleForward, StaleReply, StaleOther});
  endtask

  // Zone 1 stateless with no-match drop. Slot 40 forwards A to B, slot 41
  // B to A with mirror. Under CTRL.revalidate each case commits an edit
  // build that removes slot 41, and slot 41 comes back afterwards. Under
  // +KEEP=1 the keep commit adds slot 42 (TCP) or removes slot 41, and a
  // revalidating commit without slot 41 then takes B's decision away
  // before slot 41 comes back. One key serves every case.
  task stale_decision();
    bit      keep = (plusarg_int("KEEP", 0) != 0);
    int      sweeps = plusarg_int("SWEEPS", keep ? StaleKeepSweeps : StaleSweeps);
    int      sweep_from = plusarg_int("SWEEP_FROM", keep ? StaleKeepFrom : StaleSweepFrom);
    int      sweep_step = plusarg_int("SWEEP_STEP", keep ? StaleKeepStep : StaleSweepStep);
    int      first = keep ? -2 : -1;
    bit      ok;
    int      slots[$];
    vfw_rule rules[$];
    int      cases = 0;
    if (keep) env.test_name = "stale_decision_keep";
    need_table(ZONE_STATELESS);
    env.set_zone(StaleZone, ZONE_STATELESS, ACT_DROP, 0, ACT_DROP);
    for (int p = 0; p < Ports; p++) env.set_zone_defaults(p, 4'(StaleZone), 4'(StaleZone));
    env.write(WalkRegEventMask, 32'(StaleEventMask));
    stats.event_mask  = StaleEventMask;
    stats.reset_cycle = env.sb.accept_from - 3;
    set_all_timeouts(TimeoutMax);
    set_policy(OVERFLOW_REFUSE, 1);
    slots = '{StaleForward, StaleReply};
    rules.push_back(udp_rule(StaleAPort, StaleBPort, 0));
    rules.push_back(udp_rule(StaleBPort, StaleAPort, 1));
    place_set(slots, rules, ok);
    if (ok) calibrate(ok);
    if (ok) restore_reply(ok);
    if (!ok) return;
    open_key();

    // Held cases first, then the swept ones
    for (int i = first; i < sweeps && ok; i++) begin
      stale_mode_e mode = !keep ? STALE_REVALIDATE :
                          (i == -2) ? STALE_KEEP_MEMBER : STALE_KEEP_RETIRE;
      longint      stop = (i < 0) ? 0 : order_time + sweep_from + i * sweep_step;
      string       what;
      case (mode)
        STALE_REVALIDATE:  what = "revalidate";
        STALE_KEEP_MEMBER: what = "keep, slot 42 added";
        default:           what = "keep, slot 41 removed";
      endcase
      what = (i < 0) ? {what, ", held"} :
             $sformatf("%s, last beat %0d from the order", what, stop - order_time);
      set_policy(OVERFLOW_REFUSE, !keep);
      open_build(what, ok);
      if (ok && mode == STALE_KEEP_MEMBER)
        add_rule(StaleOther, protocol_rule(ProtoTcp, ACT_FORWARD), ok);
      if (ok && mode != STALE_KEEP_MEMBER) loader.remove(StaleReply, ok);
      if (ok) stale_case(mode, i < 0, stop, what, ok);
      if (ok && keep) begin
        set_policy(OVERFLOW_REFUSE, 1);
        open_build("B's decision taken away", ok);
        if (ok && mode == STALE_KEEP_MEMBER) loader.remove(StaleReply, ok);
        if (ok && mode == STALE_KEEP_MEMBER) loader.remove(StaleOther, ok);
        if (ok) timed_commit(ok);
      end
      if (ok) restore_reply(ok);
      cases++;
    end
    $display("STALE: %0d cases, %0d host copies checked", cases, checked_copies);
    print_outcomes("STALE");
    finish_traffic();
    drop_open_denies();
    check_records("stale decision");
    check_occupancy("after the stale decision cases");
  endtask

  // ==========================================================================
  // Stateful connection held through two revalidating walks (7.7, 8.2)
  // ==========================================================================

  function string alias_key();
    return frame_key(alias_segment(0, 8'h10, 0, 0, 0));
  endfunction

  // Handshake and one data segment each way, spaced, with new sequence
  // numbers. The stream's retransmissions then end at their sender's edge
  // and acknowledge the other side's.
  task alias_open(string what, output bit ok);
    string key = alias_key();
    alias_isn = '{$urandom(), $urandom()};
    send_spaced(alias_segment(0, 8'h02, alias_isn[0], 0, 0), 100);
    send_spaced(alias_segment(1, 8'h12, alias_isn[1], alias_isn[0] + 1, 0), 100);
    send_spaced(alias_segment(0, 8'h10, alias_isn[0] + 1, alias_isn[1] + 1, 0), 100);
    send_spaced(alias_segment(0, 8'h18, alias_isn[0] + 1, alias_isn[1] + 1, AliasPayload), 100);
    send_spaced(alias_segment(1, 8'h18, alias_isn[1] + 1, alias_isn[0] + 1 + AliasPayload,
                              AliasPayload), 100);
    env.drain(200);
    resolve_all();
    sweep.settle(env.cif.cycle);
    alias_seq = '{alias_isn[0] + 1, alias_isn[1] + 1};
    alias_ack = '{alias_isn[1] + 1 + AliasPayload, alias_isn[0] + 1 + AliasPayload};
    ok = sweep.conns.exists(key) && sweep.conns[key].state == TCP_ESTABLISHED;
    if (!ok) env.fail($sformatf("%s: the model holds no established connection", what));
  endtask

  // The connection, quiet, deleted by a revalidating commit that removes
  // its rule, as the second commit of a case does, then slot 60 back
  task alias_calibrate(output bit ok);
    string   key = alias_key();
    vfw_conn held;
    longint  from;
    longint  deleted_at;
    alias_open("calibration", ok);
    if (!ok) return;
    held = sweep.conns[key];
    open_build("calibration", ok);
    if (ok) loader.remove(AliasOpenRule, ok);
    if (!ok) return;
    from = env.cif.cycle;
    timed_commit(ok);
    if (!ok) return;
    env.drain(200);
    deleted_at = first_delete(key, from);
    if (sweep.conns.exists(key)) env.fail("calibration: the model keeps the connection");
    stats.deleted(held, StatsDeleteRevalidate, from);
    if (deleted_at < 0) begin
      env.fail("calibration: no delete record of the connection");
      ok = 0;
      return;
    end
    reach_time = deleted_at - commit_written;
    $display("STALE: calibration: COMMIT done %0d cycles after its write, the connection's delete record %0d cycles after it",
             flip_time, reach_time);
    open_build("restore", ok);
    if (ok) add_rule(AliasOpenRule, server_rule(), ok);
    if (ok) timed_commit(ok);
  endtask

  // The connection is opened under slot 60 in generation G and its frames
  // start. A revalidating commit of slot 61 in place of slot 60 (generation
  // !G) walks while they run, and an edit build that removes slot 61 is
  // then committed at once (generation G again). The frames run until the
  // second walk has ended (held) or until a last beat stop_from_write
  // cycles after the second COMMIT write. The connection must be deleted
  // with one revalidate record that carries slot 61 and generation !G, and
  // a later ACK must find no connection.
  task alias_case(bit held, longint stop_from_write, string what, output bit ok);
    string       key = alias_key();
    longint      start;
    int          ways_before, ways_after;
    vfw_frame    probe;
    vfw_tb_event records[$];
    alias_open(what, ok);
    if (!ok) return;
    alias_generation[0] = sweep.generation;
    read_occupancy(ways_before);
    open_build(what, ok);
    if (ok) loader.remove(AliasOpenRule, ok);
    if (ok) add_rule(AliasNextRule, server_rule(), ok);
    if (!ok) return;

    stream_frames.delete();
    stream_planned.delete();
    stream_tcp = 1;
    stop_at    = -1;
    thin_from  = -1;
    alias_conn = null;
    start      = env.cif.cycle + StaleLead;
    streaming  = 1;
    case_ok    = 1;
    fork
      key_stream(start, 0);
      begin
        bit step_ok;
        wait_cycle(start + 3 * StalePitch);
        commit_written = -1;
        loader.commit(step_ok);
        alias_writes[0]     = commit_written;
        alias_generation[1] = sweep.generation;
        if (step_ok) open_build(what, step_ok);
        if (step_ok) loader.remove(AliasNextRule, step_ok);
        if (step_ok) begin
          alias_conn         = sweep.conns.exists(key) ? sweep.conns[key] : null;
          env.axil.max_delay = 0;
          commit_written     = -1;
          alias_planned      = env.cif.cycle + loader.tag_window + RestartWriteEdges;
          if (!held) stop_at = alias_planned + stop_from_write;
          commit_stopping(step_ok);
          env.axil.max_delay = 3;
          alias_writes[1]    = commit_written;
          walk_end           = drained_at;
        end
        if (!step_ok) streaming = 0;
        case_ok = step_ok;
      end
    join
    ok = case_ok;
    alias_generation[2] = sweep.generation;
    env.drain(200);
    env.cycles(StaleIdle);
    probe = alias_segment(0, 8'h10, alias_seq[0] + AliasPayload, alias_ack[0], 0);
    send_spaced(probe, 200);
    env.drain(200);
    if (!ok) return;

    check_plan(what, alias_planned);
    key_deletes(key, start, records);
    $display("STALE: %s: generations %0d, %0d, %0d; from the first frame, COMMIT writes %0d and %0d, second walk ended %0d, last beat %0d (%s)",
             what, alias_generation[0], alias_generation[1], alias_generation[2],
             alias_writes[0] - start, alias_writes[1] - start, walk_end - start,
             stream_last_beat() - start,
             held ? "held past the walk's end" :
             $sformatf("%0d from the calibration record", stop_from_write - reach_time));
    foreach (records[i])
      $display("STALE: %s: delete record %0d after the second COMMIT write, reason %0d, rule %0d, generation %0d",
               what, records[i].seen_at - alias_writes[1], records[i].detail, records[i].rule,
               records[i].generation);
    print_frames(what, start);
    if (alias_generation[1] == alias_generation[0] || alias_generation[2] != alias_generation[0])
      env.fail($sformatf("%s: generations %0d, %0d, %0d, not aliased", what, alias_generation[0],
                         alias_generation[1], alias_generation[2]));
    if (alias_conn == null) begin
      env.fail($sformatf("%s: the model lost the connection in the first walk", what));
      return;
    end
    if (alias_conn.rule != AliasNextRule || alias_conn.generation != alias_generation[1])
      env.fail($sformatf("%s: the model gives the connection rule %0d generation %0d after the first walk",
                         what, alias_conn.rule, alias_conn.generation));
    if (stream_frames[0].first_cycle > alias_writes[0] - 2 * StalePitch ||
        stream_last_beat() < alias_writes[1])
      env.fail($sformatf("%s: the key's frames do not span the first walk and the second build",
                         what));
    if (held && stream_last_beat() < walk_end - 8)
      env.fail($sformatf("%s: the key's frames ended before the second walk", what));

    // Deleted by the second walk, as the first walk left it
    if (sweep.conns.exists(key))
      env.fail($sformatf("%s: the model keeps the connection that the second set denies", what));
    stats.deleted(alias_conn, StatsDeleteRevalidate, start);
    if (records.size() != 1 || records[0].detail != StatsDeleteRevalidate)
      env.fail($sformatf("%s: %0d delete records of the connection, expected one revalidate record",
                         what, records.size()));
    else if (records[0].rule != 10'(AliasNextRule) || records[0].generation != alias_generation[1])
      env.fail($sformatf("%s: delete record with rule %0d generation %0d, the connection has rule %0d generation %0d",
                         what, records[0].rule, records[0].generation, AliasNextRule,
                         alias_generation[1]));
    expect_item(probe, ACT_DROP, DROP_TCP_NO_CONN, SRC_CONN, {what, ", ACK after the walk"});
    read_occupancy(ways_after);
    if (ways_after != ways_before - 1)
      env.fail($sformatf("%s: OCCUPANCY %0d after the walks, %0d before", what, ways_after,
                         ways_before));
    check_rule_pairs(what, '{AliasOpenRule, AliasNextRule});

    // Slot 60 back for the next case
    open_build("restore", ok);
    if (ok) add_rule(AliasOpenRule, server_rule(), ok);
    if (ok) timed_commit(ok);
  endtask

  // Zone 1 stateful with no-match drop, slot 60 forwarding TCP to port 80,
  // CTRL.revalidate throughout
  task stale_alias();
    int      sweeps = plusarg_int("SWEEPS", AliasSweeps);
    int      sweep_from = plusarg_int("SWEEP_FROM", AliasSweepFrom);
    int      sweep_step = plusarg_int("SWEEP_STEP", AliasSweepStep);
    bit      ok;
    int      slots[$];
    vfw_rule rules[$];
    int      cases = 0;
    need_table(ZONE_STATEFUL);
    env.set_zone(StaleZone, ZONE_STATEFUL, ACT_DROP, 0, ACT_DROP);
    for (int p = 0; p < Ports; p++) env.set_zone_defaults(p, 4'(StaleZone), 4'(StaleZone));
    env.write(WalkRegEventMask, 32'(StaleEventMask));
    stats.event_mask  = StaleEventMask;
    stats.reset_cycle = env.sb.accept_from - 3;
    set_all_timeouts(TimeoutMax);
    set_policy(OVERFLOW_REFUSE, 1);
    slots = '{AliasOpenRule};
    rules.push_back(server_rule());
    place_set(slots, rules, ok);
    if (ok) alias_calibrate(ok);
    for (int i = -1; i < sweeps && ok; i++) begin
      longint stop = (i < 0) ? 0 : reach_time + sweep_from + i * sweep_step;
      string  what = (i < 0) ? "alias, held" :
                     $sformatf("alias, last beat %0d from the record", stop - reach_time);
      alias_case(i < 0, stop, what, ok);
      cases++;
    end
    $display("STALE: %0d cases", cases);
    print_outcomes("STALE");
    finish_traffic();
    drop_open_denies();
    check_records("stale alias");
    check_occupancy("after the alias cases");
  endtask
endclass
