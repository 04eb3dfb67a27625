// ============================================================================
// vfw_tb_walk_order.svh : denied stateless directions, long reopens in walks
// ============================================================================

// One reopening SYN of a walk and the handshake that answers it
class vfw_reopen_case;
  vfw_flow   flow;
  vfw_frame  syn;
  vfw_frame  syn_ack;
  vfw_frame  ack;
  bit [31:0] syn_end;
  bit [31:0] server_isn;
  int        stage;
endclass

class vfw_walk_order_tests extends vfw_walk_tests;
  // Stateless flows of the deny case, A on port 0 and B on port 1, with
  // delete and deny records enabled
  localparam int        DenyFlows     = 12;
  localparam bit [3:0]  DenyEventMask = 4'hC;
  localparam bit [31:0] DenyHostA     = 32'h0a01_0001;
  localparam bit [31:0] DenyHostB     = 32'h0a02_0001;
  localparam int        DenyRule      = 20;
  localparam int        DenyAllow     = 21;
  localparam int        DenyKeepRule  = 30;

  // Reopening SYNs of the data case
  localparam int        DataFlows      = 720;
  localparam int        DataPayload    = 8900;
  localparam int        DataReplyDelay = 100;
  localparam bit [31:0] DataSeqStep    = 32'd100000;
  localparam int        DataCommits    = 6;
  localparam int        HeadBytes      = 64;

  // Shared with the branches of a fork, so class members (Verilator copies
  // a task's locals into a fork)
  vfw_flow        data_pool[Ports][$];
  vfw_reopen_case walk_cases[$];
  vfw_reopen_case waiting[$];
  longint         walk_from;
  longint         walk_to;

  // Heads of the frames seen on each TX port. The scoreboard loses step
  // with the TX order after a missing frame, so the reopen checks look the
  // frames up here instead.
  bit             tx_heads[string];

  static function bit owns_order(string name);
    return name inside {"stateless_revalidate_deny", "reopen_walk_data"};
  endfunction

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    if (!owns_order(name)) begin
      super.run(name);
      return;
    end
    env.test_name = name;
    start_monitor();
    sweep.walk_built     = 1;
    sweep.full_threshold = BothBucketsWays;
    case (name)
      "stateless_revalidate_deny": stateless_revalidate_deny();
      "reopen_walk_data":          reopen_walk_data();
      default:                     ;
    endcase
    collect_failures();
    env.finish();
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // A fresh build with each rule in its given slot, committed
  task place_set(int slots[$], vfw_rule rules[$], output bit ok);
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(1, ok);
    foreach (rules[i]) begin
      longint started = env.cif.cycle;
      if (!ok) break;
      loader.add(slots[i], rules[i], ok);
      stats.cleared_at[slots[i]]   = started;
      stats.cleared_done[slots[i]] = env.cif.cycle;
    end
    if (ok) loader.commit(ok);
    if (!ok) env.fail($sformatf("set of %0d rules not committed", rules.size()));
  endtask

  function vfw_rule protocol_rule(byte unsigned protocol, vfw_action_e action,
                                  bit [15:0] dport_lo = 0, bit [15:0] dport_hi = 16'hffff);
    vfw_rule r = new();
    r.action      = action;
    r.proto_value = protocol;
    r.proto_mask  = 8'hff;
    r.dport_lo    = dport_lo;
    r.dport_hi    = dport_hi;
    return r;
  endfunction

  task check_records(string tag);
    int errors;
    resolve_all();
    errors = stats.check_events(env.sb, tag);
    if (errors != 0) env.fail($sformatf("%s: %0d event records differ from the model", tag, errors));
  endtask

  // ==========================================================================
  // A stateless direction that a revalidating walk denies (7.8, 8.2, 9)
  // ==========================================================================

  // Flow i: A port 1000 + i to B port 3000 + i on port 0, the reply on port 1
  function vfw_frame deny_datagram(int index, bit reply);
    vfw_packet pkt = new();
    pkt.protocol  = ProtoUdp;
    pkt.src_addr  = {96'h0, reply ? DenyHostB : DenyHostA};
    pkt.dst_addr  = {96'h0, reply ? DenyHostA : DenyHostB};
    pkt.src_port  = 16'((reply ? 3000 : 1000) + index);
    pkt.dst_port  = 16'((reply ? 1000 : 3000) + index);
    pkt.frame_len = 64;
    return pkt.build(reply ? 1 : 0);
  endfunction

  // The model's decision and the ports against the rule slot the case gives
  function void expect_rule(vfw_frame f, vfw_action_e action, vfw_reason_e reason, int rule,
                            string what);
    vfw_sb_item e = item_of(f);
    expect_item(f, action, reason, SRC_RULE, what);
    if (e == null) return;
    if (!e.decision.rule_valid || e.decision.rule != rule)
      env.fail($sformatf("%s: the model gives rule %0d valid %0d, the case rule %0d", what,
                         e.decision.rule, e.decision.rule_valid, rule));
    if (action == ACT_FORWARD && e.tx_seen && !e.host_seen)
      env.fail($sformatf("%s: %s forwarded with no host copy", what, f.describe()));
  endfunction

  // Deny records of a rule received from a cycle on
  function int deny_records(int rule, longint from);
    int count = 0;
    foreach (env.sb.event_frames[i]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[i]);
      if (got.kind == StatsEventDeny && got.rule == 10'(rule) && got.seen_at >= from) count++;
    end
    return count;
  endfunction

  // Zone 0 stateless with mirror, no-match drop, one rule forwarding UDP.
  // Each flow stores a decision in both directions. A revalidating fresh set
  // denies UDP to ports 1,000 to 1,999 (slot 20) ahead of a forward rule
  // (slot 21), so the replies lose their decisions and each later reply is
  // looked up and raises a deny record. A keep commit of a set that forwards
  // UDP (slot 30) must then forward the replies by slot 30.
  task stateless_revalidate_deny();
    bit       ok;
    int       slots[$];
    vfw_rule  rules[$];
    vfw_frame replies[$];
    vfw_frame originators[$];
    longint   from;
    int       records;
    need_table(ZONE_STATELESS);
    env.set_zone(0, ZONE_STATELESS, ACT_DROP, 1, ACT_DROP);
    env.write(WalkRegEventMask, 32'(DenyEventMask));
    stats.event_mask  = DenyEventMask;
    stats.reset_cycle = env.sb.accept_from - 3;
    slots.push_back(0);
    rules.push_back(protocol_rule(ProtoUdp, ACT_FORWARD));
    place_set(slots, rules, ok);
    if (!ok) return;
    set_policy(OVERFLOW_REFUSE, 1);

    // A decision in each direction
    for (int i = 0; i < DenyFlows; i++) send_spaced(deny_datagram(i, 0), 60);
    for (int i = 0; i < DenyFlows; i++) send_spaced(deny_datagram(i, 1), 60);
    env.drain();

    // Revalidating walk
    slots = '{DenyRule, DenyAllow};
    rules.delete();
    rules.push_back(protocol_rule(ProtoUdp, ACT_DROP, 16'd1000, 16'd1999));
    rules.push_back(protocol_rule(ProtoUdp, ACT_FORWARD));
    place_set(slots, rules, ok);
    if (!ok) return;
    from = env.cif.cycle;
    for (int i = 0; i < DenyFlows; i++) begin
      vfw_frame f = deny_datagram(i, 1);
      send_spaced(f, 200);
      replies.push_back(f);
    end
    for (int i = 0; i < DenyFlows; i++) begin
      vfw_frame f = deny_datagram(i, 0);
      send_spaced(f, 60);
      originators.push_back(f);
    end
    env.drain();
    foreach (replies[i])
      expect_rule(replies[i], ACT_DROP, DROP_ACL_DENY, DenyRule,
                  $sformatf("reply %0d after the revalidating walk", i));
    foreach (originators[i])
      expect_rule(originators[i], ACT_FORWARD, DROP_NONE, DenyAllow,
                  $sformatf("originator %0d after the revalidating walk", i));
    records = deny_records(DenyRule, from);
    $display("COMMIT: %0d replies after the revalidating walk, %0d deny records of rule %0d",
             replies.size(), records, DenyRule);
    if (records != DenyFlows)
      env.fail($sformatf("%0d deny records of rule %0d for %0d denied replies", records,
                         DenyRule, DenyFlows));

    // Keep walk
    set_policy(OVERFLOW_REFUSE, 0);
    slots = '{DenyKeepRule};
    rules.delete();
    rules.push_back(protocol_rule(ProtoUdp, ACT_FORWARD));
    place_set(slots, rules, ok);
    if (!ok) return;
    replies.delete();
    for (int i = 0; i < DenyFlows; i++) begin
      vfw_frame f = deny_datagram(i, 1);
      send_spaced(f, 60);
      replies.push_back(f);
    end
    env.drain();
    foreach (replies[i])
      expect_rule(replies[i], ACT_FORWARD, DROP_NONE, DenyKeepRule,
                  $sformatf("reply %0d after the keep walk", i));
    print_outcomes("COMMIT");
    finish_traffic();
    check_rule_pairs("stateless revalidate deny", '{0, DenyRule, DenyAllow, DenyKeepRule});
    check_records("stateless revalidate deny");
    check_occupancy("after the keep walk");
  endtask

  // ==========================================================================
  // Long reopening SYNs while the commit walk runs (7.4, 7.6, 8.2)
  // ==========================================================================

  // Client i of a port on that port, its server on the other, port 80
  function vfw_flow data_flow(int port, int index);
    vfw_flow fl = new();
    fl.tcp       = 1;
    fl.orig_port = port;
    fl.addr[0]   = v4({8'd10, 8'(1 + port), 8'(index / 200), 8'(index % 200 + 1)});
    fl.addr[1]   = v4({8'd10, 8'd200, 8'(port), 8'd1});
    fl.l4port[0] = 16'(30000 + index);
    fl.l4port[1] = 16'd80;
    fl.isn[0]    = $urandom();
    fl.isn[1]    = $urandom();
    fl.next_seq  = '{fl.isn[0] + 1, fl.isn[1] + 1};
    return fl;
  endfunction

  // The client's plain SYN past its edge, with data
  function vfw_frame data_syn(vfw_flow fl);
    vfw_packet pkt = fl.packet(0, fl.min_length());
    pkt.tcp_flags = 8'h02;
    pkt.seq       = fl.next_seq[0] + DataSeqStep;
    pkt.ack       = 0;
    pkt.payload   = DataPayload;
    return pkt.build(fl.orig_port);
  endfunction

  // One round of frames, one per flow, both ports in turn
  task data_round(vfw_flow list[$], int step);
    foreach (list[i]) begin
      vfw_flow  fl = list[i];
      vfw_frame f;
      if (step < 3) f = fl.open_step(step);
      else f = segment(fl, 1, 8'h04, fl.next_seq[1], 0);
      f.min_period = 8;
      env.send(f.port, f);
    end
    env.drain(200);
  endtask

  // Each port sends its clients' SYNs back to back until streaming is cleared
  task data_stream(int port);
    while (streaming && data_pool[port].size() > 0) begin
      vfw_reopen_case rc;
      if (env.rx[port].queue.size() > 0) begin
        env.cycles(1);
        continue;
      end
      rc = new();
      rc.flow    = data_pool[port].pop_front();
      rc.syn     = data_syn(rc.flow);
      rc.syn_end = syn_end_of(rc.flow);
      walk_cases.push_back(rc);
      waiting.push_back(rc);
      env.send(port, rc.syn);
    end
  endtask

  function bit [31:0] syn_end_of(vfw_flow fl);
    return fl.next_seq[0] + DataSeqStep + 1 + DataPayload;
  endfunction

  // The server's SYN+ACK and then the client's ACK, each DataReplyDelay
  // cycles after the last beat of the frame it answers
  task answer_cases();
    while (streaming || waiting.size() > 0) begin
      for (int i = 0; i < waiting.size(); i++) begin
        vfw_reopen_case rc = waiting[i];
        vfw_frame       last = (rc.stage == 0) ? rc.syn : rc.syn_ack;
        if (last.first_cycle == 0 ||
            env.cif.cycle < last.first_cycle + last.beats() - 1 + DataReplyDelay) continue;
        if (rc.stage == 0) begin
          rc.server_isn = $urandom();
          rc.syn_ack    = segment(rc.flow, 1, 8'h12, rc.server_isn, rc.syn_end);
          rc.stage      = 1;
          env.send(rc.syn_ack.port, rc.syn_ack);
        end else begin
          rc.ack   = segment(rc.flow, 0, 8'h10, rc.syn_end, rc.server_isn + 1);
          rc.stage = 2;
          env.send(rc.ack.port, rc.ack);
          waiting.delete(i);
          i--;
        end
      end
      env.cycles(1);
    end
  endtask

  function string head_of(byte unsigned bytes[$]);
    string text = "";
    for (int i = 0; i < bytes.size() && i < HeadBytes; i++) text = {text, $sformatf("%02h", bytes[i])};
    return text;
  endfunction

  task watch_tx(int port);
    byte unsigned head[$];
    forever begin
      @(posedge env.cif.clk);
      if (!(env.tx[port].vif.tvalid === 1'b1 && env.tx[port].vif.tready === 1'b1)) continue;
      if (head.size() < HeadBytes)
        for (int i = 0; i < 32; i++)
          if (env.tx[port].vif.tkeep[i]) head.push_back(env.tx[port].vif.tdata[8*i+:8]);
      if (env.tx[port].vif.tlast === 1'b1) begin
        tx_heads[head_of(head)] = 1;
        head.delete();
      end
    end
  endtask

  // A frame the model must forward, with no drop left open, and the ports
  function bit check_forwarded(vfw_frame f, string what);
    vfw_sb_item e = item_of(f);
    bit         good = 1;
    if (e == null) begin
      env.fail($sformatf("%s: not received", what));
      return 0;
    end
    if (e.decision.action != ACT_FORWARD) begin
      env.fail($sformatf("%s: the model decides %s %s, the case forward", what,
                         e.decision.action.name(), e.decision.reason.name()));
      good = 0;
    end
    foreach (e.alts[i]) if (e.alts[i].action == ACT_DROP) begin
      env.fail($sformatf("%s: the model leaves %s open", what, e.alts[i].reason.name()));
      good = 0;
      break;
    end
    if (!tx_heads.exists(head_of(f.bytes))) begin
      env.fail($sformatf("%s: %s first beat %0d not seen on TX", what, f.describe(), f.first_cycle));
      good = 0;
    end
    return good;
  endfunction

  // The same set again, by an edit build with no change (keep) or as a
  // fresh build (revalidate)
  task commit_same_set(bit fresh, output bit ok);
    vfw_rule rules[$];
    if (fresh) begin
      rules.push_back(protocol_rule(ProtoTcp, ACT_FORWARD));
      load_rules(rules, ok);
      return;
    end
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(0, ok);
    if (ok) loader.commit(ok);
  endtask

  // Zone 0 stateful, one rule forwarding TCP, events off. The connections
  // are opened and closed by a RST of the server, the clients of half of
  // them on each port. While each commit's walk runs, each port sends
  // reopening SYNs with 8,900 bytes of data at line rate, so that the walk
  // meets connections whose restart waits for a last beat. Every restart
  // must be applied at its clean last beat, so every SYN+ACK and ACK is
  // forwarded. +REVALIDATE=1 commits the set afresh under CTRL.revalidate.
  task reopen_walk_data();
    bit      ok;
    bit      fresh = (plusarg_int("REVALIDATE", 0) != 0);
    string   mode = fresh ? "revalidate" : "keep";
    int      flows = plusarg_int("FLOWS", DataFlows);
    int      commits = plusarg_int("COMMITS", DataCommits);
    vfw_rule rules[$];
    vfw_flow list[$];
    vfw_flow opened[$];
    if (fresh) env.test_name = "reopen_walk_data_revalidate";
    need_table(ZONE_STATEFUL);
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, 0, ACT_DROP);
    env.write(WalkRegEventMask, 32'h0);
    stats.event_mask = 4'h0;
    set_all_timeouts(TimeoutMax);
    rules.push_back(protocol_rule(ProtoTcp, ACT_FORWARD));
    load_rules(rules, ok);
    if (!ok) return;
    set_policy(OVERFLOW_REFUSE, fresh);
    fork
      watch_tx(0);
      watch_tx(1);
    join_none

    // Open and close: SYN, SYN+ACK, ACK, RST of the server
    for (int i = 0; i < flows / 2; i++)
      for (int p = 0; p < Ports; p++) list.push_back(data_flow(p, i));
    data_round(list, 0);
    resolve_all();
    foreach (list[i]) if (sweep.conns.exists(flow_key(list[i]))) opened.push_back(list[i]);
    for (int step = 1; step < 4; step++) data_round(opened, step);
    sweep.settle(env.cif.cycle);
    foreach (opened[i]) begin
      string key = flow_key(opened[i]);
      if (!sweep.conns.exists(key) || sweep.conns[key].state != TCP_CLOSED)
        env.fail($sformatf("flow %0d not closed in the model after the RST", i));
      data_pool[opened[i].orig_port].push_back(opened[i]);
    end
    $display("COMMIT: %0d of %0d connections opened and closed", opened.size(), list.size());
    check_occupancy("with every connection closed");

    for (int walk = 0; walk < commits; walk++) begin
      int     failed = 0;
      int     syns[Ports];
      longint invalid[Ports][2];
      foreach (invalid[p]) env.read_counter(p, DROP_TCP_INVALID, invalid[p][0]);
      walk_cases.delete();
      waiting.delete();
      streaming = 1;
      fork
        begin
          // The SYNs start once the commit is in force
          bit previous = sweep.generation;
          while (streaming && sweep.generation == previous) env.cycles(1);
          walk_from = env.cif.cycle;
          fork
            data_stream(0);
            data_stream(1);
            answer_cases();
          join
        end
        begin
          commit_same_set(fresh, ok);
          walk_to   = env.cif.cycle;
          streaming = 0;
        end
      join
      env.drain();
      if (!ok) return;
      foreach (invalid[p]) env.read_counter(p, DROP_TCP_INVALID, invalid[p][1]);

      // Every SYN, SYN+ACK and ACK forwarded
      syns = '{0, 0};
      foreach (walk_cases[i]) begin
        vfw_reopen_case rc = walk_cases[i];
        string          what = $sformatf("walk %0d, client %0d.%0d.%0d.%0d port %0d", walk,
                                         rc.flow.addr[0][31:24], rc.flow.addr[0][23:16],
                                         rc.flow.addr[0][15:8], rc.flow.addr[0][7:0],
                                         rc.flow.l4port[0]);
        bit             good;
        syns[rc.flow.orig_port]++;
        good = check_forwarded(rc.syn, {what, ", reopening SYN"});
        if (!check_forwarded(rc.syn_ack, {what, ", SYN+ACK"})) begin
          good = 0;
          $display("COMMIT: %s: SYN first beat %0d last beat %0d, SYN+ACK first beat %0d, walk commands from %0d to %0d",
                   what, rc.syn.first_cycle, rc.syn.first_cycle + rc.syn.beats() - 1,
                   rc.syn_ack.first_cycle, walk_from, walk_to);
        end
        if (!check_forwarded(rc.ack, {what, ", ACK"})) good = 0;
        if (!good) failed++;
      end
      $display("COMMIT: walk %0d (%s): %0d and %0d reopening SYNs on ports 0 and 1 in %0d cycles, %0d handshakes failed, tcp_invalid rose by %0d and %0d",
               walk, mode, syns[0], syns[1], walk_to - walk_from,
               failed, invalid[0][1] - invalid[0][0], invalid[1][1] - invalid[1][0]);
      if (syns[0] + syns[1] == 0) env.fail($sformatf("walk %0d: no reopening SYN sent", walk));
      if (failed != 0) break;

      // Closed again for the next walk
      foreach (walk_cases[i]) begin
        vfw_reopen_case rc = walk_cases[i];
        vfw_frame       f;
        rc.flow.next_seq[0] = rc.syn_end;
        rc.flow.next_seq[1] = rc.server_isn + 1;
        f = segment(rc.flow, 1, 8'h04, rc.flow.next_seq[1], 0);
        f.min_period = 8;
        env.send(f.port, f);
        data_pool[rc.flow.orig_port].push_back(rc.flow);
      end
      env.drain(200);
    end
    print_outcomes("COMMIT");
    finish_traffic();
    check_occupancy("after the walks");
  endtask
endclass
