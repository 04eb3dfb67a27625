// ============================================================================
// vfw_tb_reopen_restart.svh : reopen restarted just before the commit walk
// ============================================================================

// A host copy's first 64 bytes, first tuser word, first cycle and length
typedef struct {
  string       head;
  logic [31:0] user;
  longint      cycle;
  int          length;
} vfw_restart_copy_t;

class vfw_reopen_restart_tests extends vfw_walk_order_tests;
  // Rule slots and the server's port
  localparam int        RestartOpenRule   = 100;
  localparam int        RestartMirrorRule = 50;
  localparam int        RestartDenyRule   = 10;
  localparam bit [15:0] RestartServerPort = 16'd8080;

  // Stimulus, in cycles from the reopening SYN's first beat
  localparam int        RestartPayload  = 8900;
  localparam bit [31:0] RestartSynStep  = 32'd10;
  localparam int        RestartCommitAt = 40;
  localparam int        RestartServerAt = 207;
  localparam int        RestartClientAt = 415;
  localparam int        RestartPeriod   = 415;
  localparam int        RestartIdle     = 2000;
  localparam int        RestartLead     = 64;
  localparam int        RestartFlipAt   = 150;

  // The loader writes COMMIT its tag window after the call, and the write
  // takes two more edges with no AXI4-Lite delay
  localparam int        RestartWriteEdges = 2;

  localparam bit [3:0]  RestartEventMask = 4'hE;

  // Shared with the branches of a fork, so class members
  vfw_flow           case_flow;
  longint            start_cycle;
  int                commit_at;
  longint            commit_written;
  longint            busy_read_at;
  longint            walk_ended;
  bit                commit_ok;
  vfw_frame          client_frames[$];
  longint            client_planned[$];
  vfw_frame          server_frames[$];
  longint            server_planned[$];
  vfw_restart_copy_t copies[$];

  static function bit owns_restart(string name);
    return name == "reopen_restart";
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    bit revalidate = (plusarg_int("REVALIDATE", 0) != 0);
    int only = plusarg_int("CASE", -1);
    if (!owns_restart(name)) begin
      super.run(name);
      return;
    end
    env.test_name = revalidate ? "reopen_restart_revalidate" : "reopen_restart";
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    fork
      watch_host();
      watch_commit();
      watch_status();
    join_none
    for (int k = 0; k < 8; k++)
      if (only < 0 || only == k) restart_case(revalidate, k / 4, (k / 2) % 2, k % 2);
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Monitors
  // ==========================================================================

  task watch_host();
    byte unsigned head[$];
    logic [31:0]  user;
    longint       at;
    int           length;
    bit           in_copy = 0;
    forever begin
      @(posedge env.cif.clk);
      if (!(env.host.vif.tvalid === 1'b1 && env.host.vif.tready === 1'b1)) continue;
      if (!in_copy) begin
        head.delete();
        user    = env.host.vif.tuser;
        at      = env.cif.cycle;
        length  = 0;
        in_copy = 1;
      end
      for (int i = 0; i < 32; i++) if (env.host.vif.tkeep[i]) begin
        if (head.size() < HeadBytes) head.push_back(env.host.vif.tdata[8*i+:8]);
        length++;
      end
      if (env.host.vif.tlast === 1'b1) begin
        copies.push_back('{head: head_of(head), user: user, cycle: at, length: length});
        in_copy = 0;
      end
    end
  endtask

  // Cycle of the COMMIT write: the later of its address and data handshakes
  task watch_commit();
    longint address_at = -1;
    longint data_at = -1;
    forever begin
      @(posedge env.cif.clk);
      if (env.axil.vif.awvalid === 1'b1 && env.axil.vif.awready === 1'b1)
        address_at = (env.axil.vif.awaddr == RegLoadCmd) ? env.cif.cycle : -1;
      if (env.axil.vif.wvalid === 1'b1 && env.axil.vif.wready === 1'b1)
        data_at = (env.axil.vif.wdata[3:0] == 4'(LOAD_COMMIT)) ? env.cif.cycle : -1;
      if (address_at >= 0 && data_at >= 0) begin
        commit_written = (address_at > data_at) ? address_at : data_at;
        address_at     = -1;
        data_at        = -1;
      end
    end
  endtask

  // Address cycle of the last LOAD_STATUS read after the COMMIT write that
  // still showed busy. The new generation was not yet in force then, so the
  // walk had not started. Reads are made one at a time.
  task watch_status();
    longint address_at = -1;
    forever begin
      @(posedge env.cif.clk);
      if (env.axil.vif.arvalid === 1'b1 && env.axil.vif.arready === 1'b1)
        address_at = (env.axil.vif.araddr == RegLoadStatus) ? env.cif.cycle : -1;
      if (env.axil.vif.rvalid === 1'b1 && env.axil.vif.rready === 1'b1) begin
        if (address_at >= 0 && commit_written >= 0 && address_at > commit_written &&
            env.axil.vif.rdata[0] === 1'b1)
          busy_read_at = address_at;
        address_at = -1;
      end
    end
  endtask

  // The copy of a frame with its first beat on the host at or after a cycle
  function bit copy_of(vfw_frame f, longint from, output vfw_restart_copy_t found);
    string wanted = head_of(f.bytes);
    foreach (copies[i])
      if (copies[i].head == wanted && copies[i].cycle >= from) begin
        found = copies[i];
        return 1;
      end
    return 0;
  endfunction

  // ==========================================================================
  // Frames
  // ==========================================================================

  // Client on its port, the server on the other at port 8080. The client's
  // sequence starts at c, the server's at 0.
  function vfw_flow restart_flow(bit ipv6, int client_port);
    vfw_flow fl = new_flow(1, ipv6, client_port, 7);
    fl.l4port[1] = RestartServerPort;
    fl.isn[1]    = 0;
    fl.next_seq  = '{fl.isn[0] + 1, 1};
    return fl;
  endfunction

  function vfw_frame long_segment(vfw_flow fl, int side, byte unsigned flags, bit [31:0] seq,
                                  bit [31:0] ack);
    vfw_packet pkt = fl.packet(side, fl.min_length());
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.payload   = RestartPayload;
    return pkt.build(fl.port_of(side));
  endfunction

  task wait_cycle(longint cycle);
    while (env.cif.cycle < cycle) env.cycles(1);
  endtask

  // The driver starts a frame at its start cycle when the line-rate slot
  // allows it, which at 415 cycles apart it always does
  task send_at(vfw_frame f, longint cycle);
    while (env.rx[f.port].queue.size() > 0) env.cycles(1);
    env.rx[f.port].start_at = cycle;
    env.send(f.port, f);
  endtask

  function bit [31:0] client_seq();
    return case_flow.isn[0];
  endfunction

  // ==========================================================================
  // Traffic around the commit
  // ==========================================================================

  // The reopening SYN, then a RST+ACK every period that ends at c+1, so
  // that it lies in window before and after the restart
  task client_stream();
    vfw_frame syn = long_segment(case_flow, 0, 8'h02, client_seq() + 1 + RestartSynStep, 0);
    longint   at = start_cycle;
    client_frames.push_back(syn);
    client_planned.push_back(at);
    send_at(syn, at);
    at += RestartClientAt;
    forever begin
      vfw_frame f;
      wait_cycle(at - 4);
      if (!streaming) break;
      f = long_segment(case_flow, 0, 8'h14, client_seq() + 1 - RestartPayload, 1);
      client_frames.push_back(f);
      client_planned.push_back(at);
      send_at(f, at);
      at += RestartPeriod;
    end
  endtask

  // The server's RST+ACK acknowledges the end of the reopening SYN, which a
  // responder RST in syn_sent must do, and its sequence is in window of the
  // closed connection too
  task server_stream();
    bit [31:0] syn_end = client_seq() + 1 + RestartSynStep + 1 + RestartPayload;
    longint    at = start_cycle + RestartServerAt;
    forever begin
      vfw_frame f;
      wait_cycle(at - 4);
      if (!streaming) break;
      f = long_segment(case_flow, 1, 8'h14, 1, syn_end);
      server_frames.push_back(f);
      server_planned.push_back(at);
      send_at(f, at);
      at += RestartPeriod;
    end
  endtask

  // COMMIT written commit_at cycles after the SYN's first beat, then the
  // walk until LOAD_STATUS shows it ended
  task commit_branch();
    wait_cycle(start_cycle + commit_at - loader.tag_window - RestartWriteEdges);
    loader.commit(commit_ok);
    walk_ended = env.cif.cycle;
    streaming  = 0;
  endtask

  // ==========================================================================
  // One case
  // ==========================================================================

  task add_rule(int slot, vfw_rule r, output bit ok);
    longint started = env.cif.cycle;
    loader.add(slot, r, ok);
    stats.cleared_at[slot]   = started;
    stats.cleared_done[slot] = env.cif.cycle;
  endtask

  function int delete_records(string key, longint from, vfw_tb_delete_e reason);
    int count = 0;
    foreach (sweep.deleted[i])
      if (sweep.deleted[i].key == key && sweep.deleted[i].cycle >= from &&
          sweep.deleted[i].reason == reason) count++;
    return count;
  endfunction

  // Frames of the key checked before the walk can have started meet the
  // connection as it stands, which forwards each of them, and the reopening
  // SYN is forwarded by its own lookup. The walk starts only once the commit
  // is in force and the old generation has drained, which waits for the
  // reopening SYN's last beat when that SYN took the old generation. A check
  // is taken as coming within the tag window after the frame's first beat.
  function void expect_before_walk(longint walk_from, string what);
    vfw_frame frames[$] = {client_frames, server_frames};
    int       count = 0;
    foreach (frames[i]) begin
      vfw_sb_item e = item_of(frames[i]);
      if (frames[i].first_cycle + loader.tag_window > walk_from) continue;
      count++;
      if (e == null || e.decision.action != ACT_FORWARD)
        env.fail($sformatf("%s: the model does not forward the frame at %0d", what,
                           frames[i].first_cycle - start_cycle));
      else if (!e.tx_seen)
        env.fail($sformatf("%s: the frame at %0d, checked before the walk can have started, did not leave",
                           what, frames[i].first_cycle - start_cycle));
    end
    $display("RESTART: %s: %0d frames checked before the walk can have started (cycle %0d)",
             what, count, walk_from - start_cycle);
  endfunction

  // Frames of the key that start at or after the delete record and may
  // still be dropped as revalidated
  function int open_after_record(longint record_at);
    vfw_frame frames[$] = {client_frames, server_frames};
    int       count = 0;
    foreach (frames[i]) begin
      vfw_sb_item e = item_of(frames[i]);
      if (e == null || frames[i].first_cycle < record_at) continue;
      foreach (e.drop_alts[k]) if (e.drop_alts[k] == DROP_REVALIDATED) begin
        count++;
        break;
      end
    end
    return count;
  endfunction

  function longint first_delete(string key, longint from);
    foreach (sweep.deleted[i])
      if (sweep.deleted[i].key == key && sweep.deleted[i].cycle >= from)
        return sweep.deleted[i].cycle;
    return -1;
  endfunction

  // The model's decision for a frame against the one the specification
  // gives, rule and generation included
  function void expect_decision(vfw_frame f, vfw_action_e action, vfw_reason_e reason,
                                vfw_source_e source, int rule, bit generation, string what);
    vfw_sb_item e = item_of(f);
    expect_item(f, action, reason, source, what);
    if (e == null || action != ACT_FORWARD) return;
    if (!e.decision.rule_valid || e.decision.rule != rule || e.decision.generation != generation)
      env.fail($sformatf("%s: the model gives rule %0d valid %0d generation %0d, the case rule %0d generation %0d",
                         what, e.decision.rule, e.decision.rule_valid, e.decision.generation,
                         rule, generation));
  endfunction

  // A whole host copy of the frame with the given source, rule and
  // generation. The copies checked here have the host stream to themselves.
  function void expect_copy(vfw_frame f, vfw_source_e source, int rule, bit generation,
                            string what);
    vfw_restart_copy_t copy;
    if (!copy_of(f, f.first_cycle, copy)) begin
      env.fail($sformatf("%s: no host copy", what));
      return;
    end
    $display("RESTART: %s: host copy source %0d rule %0d valid %0d generation %0d mirror %0d",
             what, copy.user[9:7], copy.user[19:10], copy.user[20], copy.user[21], copy.user[2]);
    if (copy.length != f.length())
      env.fail($sformatf("%s: host copy of %0d bytes of %0d", what, copy.length, f.length()));
    if (copy.user[9:7] != 3'(source) || copy.user[19:10] != 10'(rule) || copy.user[20] !== 1'b1 ||
        copy.user[21] !== generation || copy.user[2] !== 1'b1)
      env.fail($sformatf("%s: host copy source %0d rule %0d valid %0d generation %0d mirror %0d, expected source %0d rule %0d generation %0d mirrored",
                         what, copy.user[9:7], copy.user[19:10], copy.user[20], copy.user[21],
                         copy.user[2], source, rule, generation));
  endfunction

  // Zone 0 stateful with no-match drop. A fresh set forwards TCP by slot 100.
  // Client C opens a connection to server S and closes it by a RST. A keep
  // commit then adds slot 50 (TCP to the server's port, mirrored), and an
  // edit build is left open: slot 10 denying the server's port under
  // CTRL.revalidate, or nothing in keep mode.
  //
  // C's reopening SYN carries 8,900 bytes, so its restart waits some 280
  // cycles for its last beat, and COMMIT is written 40 cycles after its first
  // beat. Frames of the key stay in flight through the walk: S's RST+ACK
  // from cycle 207 and C's from cycle 415, every 415 cycles, each with 8,900
  // bytes, which is 100 Gb/s or just below it. Each is in window of the
  // closed connection and of the restarted one (interface section 7.6,
  // rules 1, 10 and 11). After the walk and 2,000 idle cycles C sends a
  // RST+ACK at c+1.
  //
  // COMMIT writes the boundary tables before the new generation takes
  // force, which took about 5,000 cycles, so a COMMIT written at cycle 40
  // takes force long after the SYN's last beat. The second timing therefore
  // writes COMMIT earlier by the time the previous commit took, so that the
  // flip comes near cycle 150, inside the SYN, and the old generation
  // drains only at the SYN's last beat. The restart then lands just before
  // the walk.
  //
  // The walk must delete the connection with a revalidate record, so that
  // the last RST finds no connection, or retag it, so that the last RST
  // leaves by rule 50 with the new generation on its mirror copy.
  task restart_case(bit revalidate, bit flip_in_syn, bit ipv6, int client_port);
    string      what = $sformatf("%s, %s, client on RX%0d, %s",
                                 revalidate ? "revalidate" : "keep", ipv6 ? "IPv6" : "IPv4",
                                 client_port,
                                 flip_in_syn ? "flip inside the SYN" : "COMMIT at cycle 40");
    bit         ok;
    int         slots[$];
    vfw_rule    rules[$];
    vfw_rule    mirror_rule;
    vfw_rule    deny_rule;
    string      key;
    vfw_conn    held;
    bit         old_generation;
    bit         new_generation;
    int         ways_before;
    int         ways_after;
    longint     cut[Ports];
    longint     deleted_at;
    longint     flip_time;
    vfw_frame   syn;
    vfw_frame   last;
    vfw_sb_item syn_item;
    bit [31:0]  c;

    // Connection closed under rule 100
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 0, ACT_DROP);
    env.write(WalkRegEventMask, 32'(RestartEventMask));
    stats.event_mask  = RestartEventMask;
    stats.reset_cycle = env.sb.accept_from - 3;
    // Copies of both sides want about 1.35 beats a cycle of the host
    // stream, so a copy may be cut (interface section 6)
    env.sb.allow_host_cut = 1;
    set_all_timeouts(TimeoutMax);
    set_policy(OVERFLOW_REFUSE, 0);
    slots.push_back(RestartOpenRule);
    rules.push_back(protocol_rule(ProtoTcp, ACT_FORWARD));
    place_set(slots, rules, ok);
    if (!ok) return;
    case_flow = restart_flow(ipv6, client_port);
    c = client_seq();
    key = flow_key(case_flow);
    send_spaced(segment(case_flow, 0, 8'h02, c, 0), 100);
    send_spaced(segment(case_flow, 1, 8'h12, 0, c + 1), 100);
    send_spaced(segment(case_flow, 0, 8'h10, c + 1, 1), 100);
    send_spaced(segment(case_flow, 0, 8'h14, c + 1, 1), 100);
    env.drain(200);
    resolve_all();
    sweep.settle(env.cif.cycle);
    if (!sweep.conns.exists(key) || sweep.conns[key].state != TCP_CLOSED ||
        sweep.conns[key].rule != RestartOpenRule) begin
      env.fail($sformatf("%s: the model holds no connection closed under rule %0d (%s)", what,
                         RestartOpenRule, sweep.conns.exists(key) ?
                         $sformatf("%s rule %0d", sweep.conns[key].state.name(),
                                   sweep.conns[key].rule) : "none"));
      return;
    end

    // Keep commit adding the mirrored rule, its walk ended
    mirror_rule        = protocol_rule(ProtoTcp, ACT_FORWARD, RestartServerPort,
                                       RestartServerPort);
    mirror_rule.mirror = 1;
    loader.model_only  = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(0, ok);
    if (ok) add_rule(RestartMirrorRule, mirror_rule, ok);
    env.axil.max_delay = 0;
    commit_written     = -1;
    if (ok) loader.commit(ok);
    env.axil.max_delay = 3;
    flip_time = loader.commit_hi - commit_written;
    if (!ok) begin
      env.fail($sformatf("%s: rule %0d not committed", what, RestartMirrorRule));
      return;
    end
    old_generation = sweep.generation;
    new_generation = !old_generation;

    // The build left open for the commit under test
    if (revalidate) set_policy(OVERFLOW_REFUSE, 1);
    loader.begin_build(0, ok);
    if (ok && revalidate) begin
      deny_rule = protocol_rule(ProtoTcp, ACT_DROP, RestartServerPort, RestartServerPort);
      add_rule(RestartDenyRule, deny_rule, ok);
    end
    if (!ok) begin
      env.fail($sformatf("%s: edit build not opened", what));
      return;
    end
    env.drain(200);
    check_occupancy($sformatf("%s, before the reopen", what));
    read_occupancy(ways_before);
    held = sweep.conns[key];

    // The reopening SYN, the commit and the frames through the walk
    client_frames.delete();
    client_planned.delete();
    server_frames.delete();
    server_planned.delete();
    copies.delete();
    commit_written = -1;
    busy_read_at   = -1;
    commit_at      = flip_in_syn ? RestartFlipAt - int'(flip_time) : RestartCommitAt;
    start_cycle    = env.cif.cycle + RestartLead +
                     (commit_at < 0 ? loader.tag_window - commit_at : 0);
    env.axil.max_delay = 0;
    streaming = 1;
    fork
      client_stream();
      server_stream();
      commit_branch();
    join
    env.axil.max_delay = 3;
    while (!(env.rx[0].idle() && env.rx[1].idle())) env.cycles(1);
    env.cycles(RestartIdle);
    last = segment(case_flow, 0, 8'h14, c + 1, 1);
    send_spaced(last, 100);
    env.drain(400);
    resolve_all();
    syn = client_frames[0];
    deleted_at = first_delete(key, start_cycle);
    $display("RESTART: %s: SYN first beat %0d last beat %0d, COMMIT written at %0d (the previous one took %0d cycles), in force by %0d, walk ended by %0d, delete record at %0d, from the SYN's first beat",
             what, 0, syn.beats() - 1, commit_written - start_cycle, flip_time,
             loader.commit_hi - start_cycle, walk_ended - start_cycle,
             deleted_at < 0 ? -1 : deleted_at - start_cycle);
    $display("RESTART: %s: %0d RST+ACK of the server and %0d of the client during the walk",
             what, server_frames.size(), client_frames.size() - 1);

    // The stimulus as planned
    if (!commit_ok) env.fail($sformatf("%s: COMMIT not done", what));
    foreach (client_frames[i]) if (client_frames[i].first_cycle != client_planned[i])
      env.fail($sformatf("%s: client frame %0d first beat at %0d, planned %0d", what, i,
                         client_frames[i].first_cycle, client_planned[i]));
    foreach (server_frames[i]) if (server_frames[i].first_cycle != server_planned[i])
      env.fail($sformatf("%s: server frame %0d first beat at %0d, planned %0d", what, i,
                         server_frames[i].first_cycle, server_planned[i]));
    if (commit_written != start_cycle + commit_at)
      env.fail($sformatf("%s: COMMIT written %0d cycles after the SYN's first beat, planned %0d",
                         what, commit_written - start_cycle, commit_at));
    if (flip_in_syn && loader.commit_hi - start_cycle >= syn.beats() - 1)
      env.fail($sformatf("%s: LOAD_STATUS showed the commit done only %0d cycles after the SYN's first beat, after its last beat",
                         what, loader.commit_hi - start_cycle));
    if (server_frames.size() == 0)
      env.fail($sformatf("%s: the walk ended before the server's first RST", what));

    // The SYN is answered in the old generation by rule 50, so the drain
    // waits for its restart (interface section 8.2)
    syn_item = item_of(syn);
    if (syn_item == null || !syn_item.tx_seen)
      env.fail($sformatf("%s: the reopening SYN did not leave", what));
    expect_copy(syn, SRC_RULE, RestartMirrorRule, old_generation, {what, ", reopening SYN"});

    // The server's first RST is checked before the SYN's last beat, so it
    // meets the connection as it was: rule 100, not mirrored
    if (server_frames.size() > 0) begin
      vfw_sb_item first = item_of(server_frames[0]);
      if (first == null || first.decision.rule != RestartOpenRule || first.decision.mirror)
        env.fail($sformatf("%s: the model does not decide the server's first RST by rule %0d",
                           what, RestartOpenRule));
    end

    // Before the walk, and from the delete record to the walk's end
    expect_before_walk((busy_read_at > syn.first_cycle + syn.beats() - 1) ? busy_read_at :
                       syn.first_cycle + syn.beats() - 1, what);
    if (revalidate && deleted_at >= 0)
      $display("RESTART: %s: %0d frames after the delete record may be dropped as revalidated",
               what, open_after_record(deleted_at));

    // The walk's order
    if (revalidate) begin
      if (sweep.conns.exists(key))
        env.fail($sformatf("%s: the model keeps the connection that slot %0d denies", what,
                           RestartDenyRule));
      else stats.deleted(held, StatsDeleteRevalidate, start_cycle);
      if (delete_records(key, start_cycle, DELETE_REVALIDATE) != 1)
        env.fail($sformatf("%s: %0d revalidate delete records of the connection, expected 1",
                           what, delete_records(key, start_cycle, DELETE_REVALIDATE)));
      expect_decision(last, ACT_DROP, DROP_TCP_NO_CONN, SRC_CONN, 0, 0,
                      {what, ", RST+ACK after the walk"});
    end else begin
      if (first_delete(key, start_cycle) >= 0)
        env.fail($sformatf("%s: delete record of the connection that the keep walk retags",
                           what));
      expect_decision(last, ACT_FORWARD, DROP_NONE, SRC_CONN, RestartMirrorRule, new_generation,
                      {what, ", RST+ACK after the walk"});
      expect_copy(last, SRC_CONN, RestartMirrorRule, new_generation,
                  {what, ", RST+ACK after the walk"});
    end

    print_outcomes("RESTART");
    finish_traffic();
    foreach (cut[p]) env.read_counter(p, CntHostCut, cut[p]);
    $display("RESTART: %s: host_cut %0d and %0d", what, cut[0], cut[1]);
    check_rule_pairs(what, '{RestartDenyRule, RestartMirrorRule, RestartOpenRule});
    check_records(what);
    check_occupancy({what, ", after the walk"});
    read_occupancy(ways_after);
    $display("RESTART: %s: OCCUPANCY %0d ways before the reopen, %0d after the walk", what,
             ways_before, ways_after);
    if (ways_after != ways_before - (revalidate ? (ipv6 ? 2 : 1) : 0))
      env.fail($sformatf("%s: OCCUPANCY %0d ways after the walk, %0d before", what, ways_after,
                         ways_before));
  endtask
endclass
