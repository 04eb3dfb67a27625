// ============================================================================
// vfw_tb_lookup.svh : lookup-path tests at line rate and under commits
// ============================================================================

// ============================================================================
// One flow between an originator and a responder
// ============================================================================

class vfw_flow;
  bit          tcp;
  bit          ipv6;
  bit [3:0]    vid;               // outer VID, zero for untagged
  int          orig_port;         // ingress port of the originator's frames
  bit [127:0]  addr[2];           // index 0 originator, 1 responder
  bit [15:0]   l4port[2];
  bit [31:0]   isn[2];
  bit [31:0]   next_seq[2];
  int          sent[2];

  function int port_of(int side);
    return side == 0 ? orig_port : 1 - orig_port;
  endfunction

  // Shortest stream frame that holds the headers
  function int min_length();
    int length = 14 + (vid != 0 ? 4 : 0) + (ipv6 ? 40 : 20) + (tcp ? 20 : 8);
    return length < 60 ? 60 : length;
  endfunction

  function vfw_packet packet(int side, int length);
    vfw_packet pkt = new();
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = tcp ? ProtoTcp : ProtoUdp;
    pkt.src_addr  = addr[side];
    pkt.dst_addr  = addr[1-side];
    pkt.src_port  = l4port[side];
    pkt.dst_port  = l4port[1-side];
    pkt.frame_len = length;
    pkt.window    = 16'h8000;
    pkt.smac      = {16'h0200, 32'(side)};
    if (vid != 0) begin
      pkt.tags       = 1;
      pkt.tag_tpid[0] = 16'h8100;
      pkt.tag_vid[0] = 12'(vid);
    end
    return pkt;
  endfunction

  // Handshake frames: step 0 SYN or first datagram, 1 SYN+ACK or reply,
  // 2 ACK (TCP only). Both SYNs ask for scale 14, so the windows cover
  // every acknowledgment the data frames carry.
  function vfw_frame open_step(int step);
    vfw_packet pkt = packet(step == 1, min_length());
    if (tcp) begin
      pkt.payload = 0;
      case (step)
        0: begin
          pkt.tcp_flags = 8'h02;
          pkt.seq       = isn[0];
          pkt.ack       = 0;
          pkt.set_wscale(14);
        end
        1: begin
          pkt.tcp_flags = 8'h12;
          pkt.seq       = isn[1];
          pkt.ack       = isn[0] + 1;
          pkt.set_wscale(14);
        end
        default: begin
          pkt.tcp_flags = 8'h10;
          pkt.seq       = isn[0] + 1;
          pkt.ack       = isn[1] + 1;
        end
      endcase
      pkt.frame_len = min_length() + (step < 2 ? 4 : 0);
    end
    return pkt.build(port_of(step == 1));
  endfunction

  // A data frame of one side. TCP segments carry the rest of the frame as
  // payload, follow the sender's edge, and acknowledge the peer's SYN only,
  // which the scaled windows keep acceptable for the whole test.
  function vfw_frame data(int side, int length);
    vfw_packet pkt = packet(side, length);
    int        headers = length < min_length() ? 0 : min_length();
    if (tcp) begin
      int payload = length - (14 + (vid != 0 ? 4 : 0) + (ipv6 ? 40 : 20) + 20);
      pkt.tcp_flags = 8'h10;
      pkt.seq       = next_seq[side];
      pkt.ack       = isn[1-side] + 1;
      pkt.payload   = payload;
      next_seq[side] += payload;
    end
    sent[side]++;
    return pkt.build(port_of(side));
  endfunction
endclass

// ============================================================================
// Tests
// ============================================================================

class vfw_lookup_tests extends vfw_tests;
  vfw_flow flows[$];

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    env.test_name = name;
    case (name)
      "hit_line_rate":  hit_line_rate();
      "hit_behind_syn": hit_behind_syn();
      "acl_random":     acl_random();
      "hash_key":       hash_key();
      "drop_sweep":     drop_sweep();
      "loader_status":  loader_status();
      "loader_rows":    loader_rows();
      default: begin
        super.run(name);
        return;
      end
    endcase
    env.finish();
  endtask

  // ==========================================================================
  // Flows and connections
  // ==========================================================================

  function bit [127:0] v4(bit [31:0] a);
    return {96'h0, a};
  endfunction

  // A flow whose originator sends on the given port. Addresses keep the
  // originator on the side of its port so that tests read naturally.
  function vfw_flow new_flow(bit tcp, bit ipv6, int orig_port, int index);
    vfw_flow fl = new();
    fl.tcp       = tcp;
    fl.ipv6      = ipv6;
    fl.orig_port = orig_port;
    if (ipv6) begin
      fl.addr[0] = {16'h2001, 16'h0db8, 16'(orig_port), 16'(tcp), 32'h0, 32'(index + 1)};
      fl.addr[1] = {16'h2001, 16'h0db8, 16'h00ff, 16'(1 - orig_port), 32'h0, 32'(index + 1)};
    end else begin
      fl.addr[0] = v4({8'd10, 8'(orig_port), 8'(tcp), 8'(index + 1)});
      fl.addr[1] = v4({8'd10, 8'd200, 8'(1 - orig_port), 8'(index + 1)});
    end
    fl.l4port[0] = 16'(20000 + 64 * orig_port + index);
    fl.l4port[1] = tcp ? 16'd443 : 16'd4789;
    fl.isn[0]    = $urandom();
    fl.isn[1]    = $urandom();
    fl.next_seq  = '{fl.isn[0] + 1, fl.isn[1] + 1};
    return fl;
  endfunction

  // Open every flow in rounds (first frames, replies, ACKs), each spaced so
  // that its frames have committed before the next. A last round sends an
  // empty segment from each side of a TCP flow, which replaces the unscaled
  // window of its SYN.
  task open_flows(vfw_flow list[$]);
    for (int step = 0; step < 4; step++) begin
      foreach (list[i]) begin
        vfw_frame f;
        if (step >= 2 && !list[i].tcp) continue;
        if (step < 3) f = list[i].open_step(step);
        else begin
          f = list[i].data(0, list[i].min_length());
          f.min_period = 12;
          env.send(f.port, f);
          f = list[i].data(1, list[i].min_length());
        end
        f.min_period = 12;
        env.send(f.port, f);
      end
      env.drain(200);
    end
  endtask

  // A flow is established in the model
  function bit established(vfw_flow fl);
    vfw_packet    pkt = fl.packet(0, fl.min_length());
    vfw_frame     f = pkt.build(fl.orig_port);
    vfw_tb_desc_t d = env.model.parse(f);
    bit           upper;
    string        key = env.model.key_of(d, upper);
    if (!env.model.conns.exists(key)) return 0;
    return env.model.conns[key].state inside {TCP_ESTABLISHED, PSEUDO_ESTABLISHED};
  endfunction

  // 32 flows: each port originates four TCP and four UDP flows in each family
  task hit_setup(output bit ok);
    vfw_rule rules[$];
    stateful_setup(ok);
    if (!ok) return;
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++)
        for (int i = 0; i < 4; i++) flows.push_back(new_flow(kind[0], kind[1], p, i));
    open_flows(flows);
    foreach (flows[i])
      if (!established(flows[i])) begin
        env.fail($sformatf("flow %0d (tcp %0d ipv6 %0d) not established in the model", i,
                           flows[i].tcp, flows[i].ipv6));
        ok = 0;
      end
  endtask

  // A data frame of a random flow side that sends on this port and fits
  function vfw_frame hit_frame(int port, int length);
    for (int tries = 0; tries < 200; tries++) begin
      vfw_flow fl = flows[$urandom_range(0, flows.size() - 1)];
      int      side = (fl.orig_port == port) ? 0 : 1;
      if (fl.min_length() > length) continue;
      return fl.data(side, length);
    end
    return null;
  endfunction

  // Latency of connection hits only, first beat in to first beat out
  function longint hit_latency(int port, int from, output int count, output real mean);
    longint worst = 0;
    longint sum = 0;
    count = 0;
    for (int i = from; i < env.sb.items[port].size(); i++) begin
      vfw_sb_item e = env.sb.items[port][i];
      longint     cycles;
      if (!e.tx_seen || e.decision.source != SRC_CONN) continue;
      cycles = e.tx_cycle - e.frame.first_cycle;
      if (cycles > worst) worst = cycles;
      sum += cycles;
      count++;
    end
    mean = count > 0 ? real'(sum) / real'(count) : 0.0;
    return worst;
  endfunction

  // ==========================================================================
  // Line rate on both ports, every frame a hit
  // ==========================================================================

  task hit_line_rate();
    int  wire_len = plusarg_int("WIRE", 64);
    bit  mixed = plusarg_int("RANDOM_SIZES", 0) != 0;
    int  length = vfw_traffic::stream_len(wire_len);
    int  budget = plusarg_int("RX_CYCLES", 20000);
    int  frames;
    int  sent[Ports];
    int  from[Ports];
    bit  ok;
    env.test_name = mixed ? "hit_line_rate_mixed" : $sformatf("hit_line_rate_%0d", wire_len);
    frames = int'(longint'(budget) * 1000 / vfw_wire_millicycles(mixed ? 1000 : length));
    if (frames < 24) frames = 24;
    hit_setup(ok);
    if (!ok) return;
    foreach (from[p]) from[p] = env.sb.items[p].size();

    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f = hit_frame(p, mixed ? gen.random_length(70) : length);
        if (f == null) begin
          env.fail($sformatf("no flow fits a %0d-byte frame", length));
          return;
        end
        env.send(p, f);
        sent[p]++;
      end
    finish_traffic();
    print_outcomes("HITS");

    for (int p = 0; p < Ports; p++) begin
      int     count;
      real    mean;
      longint worst = hit_latency(p, from[p], count, mean);
      longint rx_cycles = env.rx[p].last_start_cycle - env.sb.items[p][from[p]].frame.first_cycle;
      if (count != sent[p])
        env.fail($sformatf("port %0d: %0d of %0d hits left", p, count, sent[p]));
      $display("LATENCY: hits %s port %0d frames %0d max %0d mean %0.1f cycles",
               mixed ? "mixed" : $sformatf("wire %0d", wire_len), p, count, worst, mean);
      if (!mixed)
        $display("LINE_RATE: hits wire %0d bytes port %0d frames %0d in %0d RX cycles (%0.2f Gb/s)",
                 wire_len, p, sent[p], rx_cycles,
                 real'(sent[p] - 1) * real'(length + 24) * 8.0 * 0.575 / real'(rx_cycles));
      if (worst > 64) env.fail($sformatf("port %0d worst hit latency %0d cycles, limit 64", p,
                                         worst));
    end
    check_occupancy("after the hits");
  endtask

  // ==========================================================================
  // Hits right behind new flows' SYNs, with and without a flood on port 1
  // ==========================================================================

  task hit_behind_syn();
    bit ok;
    int pairs = plusarg_int("PAIRS", 600);
    hit_setup(ok);
    if (!ok) return;
    for (int phase = 0; phase < 2; phase++) begin
      int     first_item = env.sb.items[0].size();
      longint worst = 0;
      longint sum = 0;
      int     count = 0;
      env.model.busy_port[1] = (phase == 1);

      // Port 0: a new flow's SYN, then three hits back to back, at line rate.
      // Port 1: hits, or a random-tuple SYN flood.
      for (int i = 0; i < pairs; i++) begin
        vfw_frame syn = tcp(0, {8'd10, 8'd50 + 8'(phase), 16'(i)}, 32'h0a05_0001,
                            16'(1024 + i), 16'd80, 8'h02, $urandom(), 0);
        env.send(0, syn);
        repeat (3) env.send(0, hit_frame(0, 60));
        repeat (4) begin
          if (phase == 0) env.send(1, hit_frame(1, 60));
          else env.send(1, tcp(1, $urandom(), $urandom(), 16'($urandom()), 16'($urandom()),
                               8'h02, $urandom(), 0));
        end
      end
      env.drain();

      // Hits only; the SYNs ahead of them are held to a looser budget
      for (int i = first_item; i < env.sb.items[0].size(); i++) begin
        vfw_sb_item e = env.sb.items[0][i];
        longint     cycles;
        if (e.decision.source != SRC_CONN) continue;
        if (!e.tx_seen) begin
          env.fail($sformatf("%s: hit did not leave", e.frame.describe()));
          continue;
        end
        cycles = e.tx_cycle - e.frame.first_cycle;
        if (cycles > worst) worst = cycles;
        sum += cycles;
        count++;
      end
      $display("LATENCY: hits behind SYNs, %s, port 0 frames %0d max %0d mean %0.1f cycles",
               phase == 0 ? "hits on port 1" : "SYN flood on port 1", count, worst,
               count > 0 ? real'(sum) / real'(count) : 0.0);
      if (count < 3 * pairs) env.fail($sformatf("only %0d hits measured", count));
      if (worst > 64)
        env.fail($sformatf("worst hit latency %0d cycles behind SYNs, limit 64", worst));
      foreach (env.sb.items[0][i])
        if (i >= first_item && !env.sb.items[0][i].tx_seen)
          env.fail($sformatf("%s did not leave (%s)", env.sb.items[0][i].frame.describe(),
                             env.sb.items[0][i].decision.reason.name()));
    end
    env.check_counters();
    check_occupancy("after the SYNs");
  endtask

  // ==========================================================================
  // Random rule sets, commits in mid-traffic
  // ==========================================================================

  // Address pools the rules and the traffic share
  bit [127:0] pool4[8];
  bit [127:0] pool6[8];
  bit [15:0]  port_points[12] = '{16'd0, 16'd1, 16'd53, 16'd79, 16'd80, 16'd443, 16'd1023,
                                  16'd1024, 16'd8080, 16'd32767, 16'd49152, 16'd65535};

  function void make_pools();
    foreach (pool4[i]) pool4[i] = {80'h0, 16'hffff, 8'd10, 8'(i / 4), 8'd0, 8'(1 + i % 4)};
    foreach (pool6[i])
      pool6[i] = {16'h2001, 16'h0db8, 16'(i / 4), 16'h0, 32'h0, 16'h0, 16'(1 + i % 4)};
  endfunction

  function bit [127:0] prefix_mask(int length);
    bit [127:0] mask = '0;
    for (int b = 0; b < length; b++) mask[127-b] = 1;
    return mask;
  endfunction

  function bit [15:0] port_near();
    int pick = $urandom_range(0, 3);
    bit [15:0] point = port_points[$urandom_range(0, 11)];
    if (pick == 0 && point > 0) return point - 1;
    if (pick == 1 && point < 16'hffff) return point + 1;
    if (pick == 2) return 16'($urandom());
    return point;
  endfunction

  function void port_range(output bit [15:0] lo, output bit [15:0] hi);
    int pick = $urandom_range(0, 9);
    bit [15:0] a = port_near();
    bit [15:0] b = port_near();
    if (pick < 3) begin
      lo = 0;
      hi = 16'hffff;
    end else if (pick < 5) begin
      lo = a;
      hi = a;
    end else begin
      lo = (a < b) ? a : b;
      hi = (a < b) ? b : a;
    end
  endfunction

  function void address_rule(output bit [127:0] value, output bit [127:0] mask, input bit ipv6);
    int pick = $urandom_range(0, 9);
    if (pick < 3) begin
      value = '0;
      mask  = '0;
    end else if (ipv6) begin
      value = pool6[$urandom_range(0, 7)];
      mask  = prefix_mask($urandom_range(32, 128));
    end else begin
      value = pool4[$urandom_range(0, 7)];
      mask  = prefix_mask(96 + $urandom_range(8, 32));
    end
    value &= mask;
  endfunction

  function vfw_rule random_rule();
    vfw_rule r = new();
    bit      ipv6 = $urandom_range(0, 1);
    int      kind = $urandom_range(0, 9);
    address_rule(r.src_value, r.src_mask, ipv6);
    address_rule(r.dst_value, r.dst_mask, ipv6);
    if ($urandom_range(0, 3) == 0) begin
      r.zone_value = $urandom_range(0, 1);
      r.zone_mask  = 4'hf;
    end
    case ($urandom_range(0, 5))
      0, 1: begin
        r.proto_value = ProtoUdp;
        r.proto_mask  = 8'hff;
      end
      2: begin
        r.proto_value = ProtoTcp;
        r.proto_mask  = 8'hff;
      end
      3: begin
        r.proto_value = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
        r.proto_mask  = 8'hff;
      end
      default: ;
    endcase
    case ($urandom_range(0, 7))
      0: begin
        r.flags_value[AclFlagIpv6] = ipv6;
        r.flags_mask[AclFlagIpv6]  = 1;
      end
      1: begin
        r.flags_value[AclFlagNonFirst] = 1;
        r.flags_mask[AclFlagNonFirst]  = 1;
      end
      2: begin
        r.flags_value[AclFlagFirst] = 1;
        r.flags_mask[AclFlagFirst]  = 1;
      end
      3: begin
        r.flags_value[AclFlagNonFirst] = 0;
        r.flags_mask[AclFlagNonFirst]  = 1;
      end
      default: ;
    endcase
    port_range(r.sport_lo, r.sport_hi);
    port_range(r.dport_lo, r.dport_hi);
    if (kind < 5) r.action = ACT_FORWARD;
    else if (kind < 8) r.action = ACT_DROP;
    else r.action = ACT_PUNT;
    r.mirror = (r.action == ACT_FORWARD) && ($urandom_range(0, 2) == 0);
    return r;
  endfunction

  // A new flow's first frame from the pools: UDP, a plain SYN, ICMP echo,
  // or a fragment, in either family and zone
  function vfw_frame new_flow_frame(int port);
    vfw_packet pkt = new();
    bit        ipv6 = $urandom_range(0, 1);
    int        pick = $urandom_range(0, 9);
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.src_addr  = ipv6 ? pool6[$urandom_range(0, 7)] : {96'h0, pool4[$urandom_range(0, 7)][31:0]};
    pkt.dst_addr  = ipv6 ? pool6[$urandom_range(0, 7)] : {96'h0, pool4[$urandom_range(0, 7)][31:0]};
    if ($urandom_range(0, 4) == 0)
      pkt.src_addr = ipv6 ? {$urandom(), $urandom(), $urandom(), $urandom()} : {96'h0, $urandom()};
    pkt.src_port  = port_near();
    pkt.dst_port  = port_near();
    pkt.frame_len = $urandom_range(0, 3) == 0 ? $urandom_range(129, 400) : $urandom_range(60, 128);
    pkt.smac      = {16'h0200, $urandom()};
    if ($urandom_range(0, 3) == 0) begin
      pkt.tags       = 1;
      pkt.tag_tpid[0] = 16'h8100;
      pkt.tag_vid[0] = 12'd100;
    end
    case (pick)
      0, 1, 2: pkt.protocol = ProtoUdp;
      3, 4: begin
        pkt.protocol  = ProtoTcp;
        pkt.tcp_flags = 8'h02;
        pkt.seq       = $urandom();
      end
      5: begin
        pkt.protocol  = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
        pkt.icmp_type = ipv6 ? 8'd128 : 8'd8;
        pkt.icmp_id   = 16'($urandom());
      end
      6: begin
        pkt.protocol  = ProtoTcp;
        pkt.tcp_flags = 8'h10;
        pkt.seq       = $urandom();
      end
      default: begin
        bit first = $urandom_range(0, 1);
        pkt.protocol = ProtoUdp;
        if (ipv6) pkt.add_ext(44, 8, first ? 0 : $urandom_range(1, 8000), 1);
        else begin
          pkt.frag_offset = first ? 0 : $urandom_range(1, 8000);
          pkt.more_frags  = 1;
        end
      end
    endcase
    return pkt.build(port);
  endfunction

  // Keys already used by a new-flow frame, so that every new flow is new
  bit used_key[string];

  function bit fresh_key(vfw_frame f);
    vfw_tb_desc_t d = env.model.parse(f);
    bit           upper;
    string        key;
    if (d.frag == FRAG_NONFIRST) return 1;
    key = env.model.key_of(d, upper);
    if (used_key.exists(key) || env.model.conns.exists(key)) return 0;
    used_key[key] = 1;
    return 1;
  endfunction

  // Queue a stretch of mixed traffic on both ports: new flows, non-first
  // fragments and hits on established flows, spaced so that the ACL is never
  // the limit and host copies are never cut
  task queue_traffic(int frames);
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f;
        if (flows.size() > 0 && $urandom_range(0, 2) == 0) f = hit_frame(p, $urandom_range(60, 300));
        else begin
          do f = new_flow_frame(p); while (!fresh_key(f));
        end
        f.min_period = $urandom_range(8, 40);
        env.send(p, f);
      end
  endtask

  // A random set of rules in priority order
  function void random_set(ref vfw_rule rules[$], input int count);
    rules.delete();
    repeat (count) rules.push_back(random_rule());
    // A catch-all at the end in half of the sets, the zone action otherwise
    if ($urandom_range(0, 1) != 0) rules.push_back(allow_all());
  endfunction

  // Edit build: remove some live rules and add new ones at random free slots
  task edit_build(output bit ok);
    int live_slots[$];
    int removes = $urandom_range(1, 8);
    int adds = $urandom_range(1, 10);
    loader.begin_build(0, ok);
    foreach (loader.member[loader.live()][s]) if (loader.member[loader.live()][s]) live_slots.push_back(s);
    live_slots.shuffle();
    for (int i = 0; ok && i < removes && i < live_slots.size(); i++) loader.remove(live_slots[i], ok);
    for (int i = 0; ok && i < adds; i++) begin
      int slot;
      do slot = $urandom_range(0, loader.slots - 1);
      while (loader.member[0][slot] || loader.member[1][slot]);
      loader.add(slot, random_rule(), ok);
    end
    if (ok) loader.commit(ok);
  endtask

  // A class member, since Verilator gives a join_none process its own copy
  // of a task's local variable, so that the traffic would never stop
  bit loading;

  task acl_random();
    vfw_rule rules[$];
    bit      ok;
    int      chunk = plusarg_int("FRAMES", 500);
    make_pools();
    need_table(ZONE_STATEFUL);
    env.set_zone(1, ZONE_STATEFUL, ACT_FORWARD, 0, ACT_PUNT);
    for (int p = 0; p < Ports; p++) env.set_vlan(p, 0, 1, 12'd100, 4'd1);
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);

    // Initial set, then established flows on it where it allows them
    random_set(rules, $urandom_range(20, 40));
    rules.push_front(allow_flows(1));
    rules.push_front(allow_flows(0));
    loader.load_fresh(rules, ok);
    if (!ok) return;
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++) flows.push_back(new_flow(kind[0], kind[1], p, 8 + kind));
    open_flows(flows);
    foreach (flows[i]) if (!established(flows[i])) env.fail($sformatf("flow %0d not established", i));

    // Traffic with a fresh and an edit commit inside it, then traffic alone
    // Traffic keeps coming while a load runs, so that frames meet the commit
    for (int round = 0; ok && round < 3; round++) begin
      loading = 1;
      queue_traffic(chunk);
      if (round < 2)
        fork
          while (loading) begin
            if (env.rx[0].queue.size() < 8 && env.rx[1].queue.size() < 8) queue_traffic(8);
            env.cycles(16);
          end
        join_none
      env.cycles($urandom_range(200, 2000));
      if (round == 0) begin
        random_set(rules, $urandom_range(20, 60));
        rules.push_front(allow_flows(1));
        rules.push_front(allow_flows(0));
        loader.load_fresh(rules, ok);
      end else if (round == 1) edit_build(ok);
      loading = 0;
      if (round < 2) begin
        int in_window = 0;
        foreach (env.sb.items[p]) foreach (env.sb.items[p][i])
          if (env.sb.items[p][i].frame.first_cycle >= loader.commit_lo &&
              env.sb.items[p][i].frame.first_cycle <= loader.commit_hi) in_window++;
        $display("COMMIT: %s build, window %0d cycles holding %0d first beats, %0d rules in force, %0d slots free",
                 round == 0 ? "fresh" : "edit", loader.commit_hi - loader.commit_lo, in_window,
                 loader.members(loader.live()), loader.free_slots());
        if (in_window == 0) env.fail("no frame began inside the commit window");
      end
      env.drain();
    end
    env.check_counters();

    print_outcomes("ACL_RANDOM");
    check_occupancy("after the traffic");
  endtask

  // First rules of every set: the established flows of the test stay allowed
  function vfw_rule allow_flows(bit ipv6);
    vfw_rule r = new();
    r.dport_lo = 16'd443;
    r.dport_hi = 16'd4789;
    r.sport_lo = 16'd20000;
    r.sport_hi = 16'd20127;
    r.src_value = ipv6 ? {16'h2001, 16'h0db8, 96'h0} : {80'h0, 16'hffff, 8'd10, 24'h0};
    r.src_mask  = prefix_mask(ipv6 ? 32 : 104);
    return r;
  endfunction

  // ==========================================================================
  // Hash keys: written only while the table is empty
  // ==========================================================================

  task expect_status_empty(bit empty, string when);
    bit [31:0] word;
    env.read(RegStatus, word);
    if (word[StatusTableEmpty] != empty)
      env.fail($sformatf("STATUS.table_empty %0d %s", word[StatusTableEmpty], when));
  endtask

  task hash_key();
    bit [31:0] reset_key[4] = '{32'h9E3779B9, 32'h7F4A7C15, 32'h85EBCA6B, 32'hC2B2AE35};
    bit [31:0] key[4];
    bit        ok;
    for (int round = 0; round < 2; round++) begin
      vfw_rule rules[$];
      need_table(ZONE_STATEFUL);
      expect_status_empty(1, "after the walk");
      for (int w = 0; w < 4; w++) expect_read(RegHashKeyBase + 16'(4 * w), reset_key[w]);

      // A new key while empty
      foreach (key[w]) key[w] = $urandom();
      for (int w = 0; w < 4; w++) begin
        expect_write(RegHashKeyBase + 16'(4 * w), key[w]);
        expect_read(RegHashKeyBase + 16'(4 * w), key[w]);
      end

      // Traffic under the new key: connections open and hit
      rules.push_back(allow_all());
      load_rules(rules, ok);
      if (!ok) return;
      expect_status_empty(1, "after a rule load with no traffic");
      flows.delete();
      for (int p = 0; p < Ports; p++)
        for (int kind = 0; kind < 4; kind++)
          for (int i = 0; i < 8; i++) flows.push_back(new_flow(kind[0], kind[1], p, i));
      open_flows(flows);
      for (int i = 0; i < 400; i++)
        for (int p = 0; p < Ports; p++) env.send(p, hit_frame(p, $urandom_range(60, 200)));
      finish_traffic();
      foreach (flows[i]) if (!established(flows[i])) env.fail($sformatf("flow %0d not established", i));
      check_occupancy($sformatf("under key set %0d", round));
      expect_status_empty(0, "with connections");

      // Refused while the table holds connections, and the value kept
      for (int w = 0; w < 4; w++) begin
        expect_write(RegHashKeyBase + 16'(4 * w), ~key[w], 2'b10);
        expect_read(RegHashKeyBase + 16'(4 * w), key[w]);
      end
    end
  endtask

  // ==========================================================================
  // Every length from 64 to 1,518 bytes, half the frames denied by a rule
  // ==========================================================================

  task drop_sweep();
    vfw_rule   rules[$];
    vfw_rule   deny = new();
    bit        ok;
    bit [31:0] free;
    int        forwarded[Ports];
    int        denied[Ports];
    int        lost = 0;
    int        from[Ports];
    hit_setup(ok);
    if (!ok) return;

    // Rule 0 denies UDP to ports 7000 to 7999, then the flows stay allowed
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoUdp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd7000;
    deny.dport_hi    = 16'd7999;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    foreach (from[p]) from[p] = env.sb.items[p].size();

    for (int length = 60; length <= 1514; length++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f;
        if ($urandom_range(0, 1) == 0) begin
          vfw_packet pkt = gen.base(length);
          pkt.protocol = ProtoUdp;
          pkt.dst_port = 16'($urandom_range(7000, 7999));
          f = pkt.build(p);
          denied[p]++;
        end else begin
          f = hit_frame(p, length);
          forwarded[p]++;
        end
        env.send(p, f);
      end
    finish_traffic();

    for (int p = 0; p < Ports; p++) begin
      int left = 0;
      int deny_seen = 0;
      for (int i = from[p]; i < env.sb.items[p].size(); i++) begin
        vfw_sb_item e = env.sb.items[p][i];
        if (e.decision.action == ACT_FORWARD && !e.tx_seen) lost++;
        if (e.tx_seen) left++;
        if (e.decision.reason == DROP_ACL_DENY) deny_seen++;
      end
      $display("DROP_SWEEP: port %0d frames %0d forwarded %0d of %0d, denied %0d of %0d", p,
               env.sb.items[p].size() - from[p], left, forwarded[p], deny_seen, denied[p]);
      if (left != forwarded[p]) env.fail($sformatf("port %0d: %0d of %0d hits left", p, left,
                                                   forwarded[p]));
      if (deny_seen != denied[p]) env.fail($sformatf("port %0d: the model denies %0d of %0d", p,
                                                     deny_seen, denied[p]));
    end
    env.sb.report_latency();
    env.read(RegBufFree, free);
    if (free != 512) env.fail($sformatf("BUF_FREE %0d after the sweep", free));
    check_occupancy("after the sweep");
  endtask

  // ==========================================================================
  // Loader results other than ok
  // ==========================================================================

  task loader_status();
    vfw_rule          rules[$];
    vfw_rule          bad;
    vfw_load_status_t st;
    bit               ok;
    need_table(ZONE_STATEFUL);
    loader.model_only = 0;

    // Idle after the boundary tables are written, staging registers after
    // reset, fields, and the rest of the window
    begin
      vfw_load_status_t idle;
      loader.poll(idle);
    end
    expect_read(RegLoadStatus, 32'h0);
    expect_read(RegLoadFree, VfwCfgDefault.rules);
    expect_read(RegRuleSlot, 32'h0);
    expect_read(RegRuleMisc, 32'h0);
    expect_read(RegRuleDport, 32'h0);
    expect_read(RegLoadCmd, 32'h0);
    expect_write(RegRuleMisc, 32'hFFFF_FFFF);
    expect_read(RegRuleMisc, 32'h000F_FF0F);
    expect_write(RegRuleMiscMask, 32'hFFFF_FFFF);
    expect_read(RegRuleMiscMask, 32'h000F_FF0F);
    expect_write(RegRuleSlot, 32'hFFFF_FFFF);
    expect_read(RegRuleSlot, 32'h0000_03FF);
    expect_write(RegRuleAction, 32'h0000_0006);
    expect_write(RegRuleAction, 32'h0000_0003);
    expect_read(RegRuleAction, 32'h0000_0002);
    expect_read(RegLoaderBase + 16'h0068, 32'h0, 2'b10);
    expect_write(RegLoaderBase + 16'h00FC, 32'h0, 2'b10);
    loader.staged.delete();

    // No build open, unknown code
    loader.stage(allow_all());
    env.write(RegRuleSlot, 32'd5);
    loader.expect_command(LOAD_ADD, LOAD_ERR_NO_BUILD, ok, "with no build");
    loader.expect_command(LOAD_REMOVE, LOAD_ERR_NO_BUILD, ok, "with no build");
    loader.expect_command(LOAD_COMMIT, LOAD_ERR_NO_BUILD, ok, "with no build");
    loader.expect_command(LOAD_ABORT, LOAD_ERR_NO_BUILD, ok, "with no build");
    loader.expect_command(vfw_load_cmd_e'(4'd9), LOAD_ERR_OP, ok, "code 9");

    // A live set in slots 0 to 3
    repeat (4) rules.push_back(random_rule());
    loader.load_fresh(rules, ok);
    if (!ok) return;

    // An open build refuses another BEGIN, a live slot or one past the last
    // refuses an add, a port range upside down refuses an add, and a slot
    // outside the shadow cannot be removed. None of these changes anything.
    loader.begin_build(0, ok);
    loader.expect_command(LOAD_BEGIN_FRESH, LOAD_ERR_BUSY, ok, "with a build open");
    env.write(RegRuleSlot, 32'd2);
    loader.expect_command(LOAD_ADD, LOAD_ERR_SLOT, ok, "into a live slot");
    if (VfwCfgDefault.rules < 1024) begin
      env.write(RegRuleSlot, 32'(VfwCfgDefault.rules + 5));
      loader.expect_command(LOAD_ADD, LOAD_ERR_SLOT, ok, "past the last slot");
    end
    bad = allow_all();
    bad.sport_lo = 16'd2000;
    bad.sport_hi = 16'd1999;
    loader.stage(bad);
    env.write(RegRuleSlot, 32'd100);
    loader.expect_command(LOAD_ADD, LOAD_ERR_RANGE, ok, "with a source range upside down");
    loader.expect_command(LOAD_REMOVE, LOAD_ERR_NOT_MEMBER, ok, "of a free slot");
    loader.abort(ok);
    loader.check_free();
    begin
      bit [31:0] word;
      env.read(RegLoadStatus, word);
      st = loader.unpack(word);
      if (st.build_open || st.draining || st.commits != 1 || st.in_force != loader.live())
        env.fail($sformatf("LOAD_STATUS %08h after ABORT", word));
    end

    // The set in force still decides
    for (int i = 0; i < 200; i++) begin
      vfw_frame f;
      do f = new_flow_frame(i % 2); while (!fresh_key(f));
      f.min_period = 20;
      env.send(i % 2, f);
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Interval rows: a fresh build always fits, an edit build can run out
  // ==========================================================================

  // Rule "destination port at least k" with an action that varies with k
  function vfw_rule at_least(int k);
    vfw_rule r = new();
    r.proto_value = ProtoUdp;
    r.proto_mask  = 8'hff;
    r.dport_lo    = 16'(k);
    r.dport_hi    = 16'hffff;
    r.action      = vfw_action_e'(k % 3);
    return r;
  endfunction

  // UDP frames to ports around every boundary of the sets, decided by the
  // model and checked at the ports. Each round uses its own source port, so
  // that every frame is a new flow.
  int probe_round;

  task probe_ports(int top_port);
    probe_round++;
    for (int port = 0; port <= top_port; port++) begin
      vfw_packet pkt = gen.base(60);
      pkt.protocol = ProtoUdp;
      pkt.src_port = 16'(5000 + probe_round);
      pkt.dst_port = 16'(port);
      pkt.src_addr = {96'h0, 32'h0a0b_0000 + 32'(port)};
      begin
        vfw_frame f = pkt.build(port % 2);
        f.min_period = 16;
        env.send(port % 2, f);
      end
    end
    env.drain();
  endtask

  task expect_rows(int dport_rows_least, string when, output int dport_rows);
    bit [31:0] word;
    env.read(RegLoadRows, word);
    dport_rows = word[24:16];
    $display("LOAD: free interval rows %s: source port %0d, destination port %0d", when,
             word[8:0], word[24:16]);
    if (word[24:16] < dport_rows_least)
      env.fail($sformatf("%0d free destination-port rows %s, at least %0d expected",
                         word[24:16], when, dport_rows_least));
  endtask

  task loader_rows();
    vfw_rule          rules[$];
    bit               ok;
    int               free_rows;
    int               added = 0;
    vfw_load_status_t st;
    need_table(ZONE_STATEFUL);
    loader.model_only = 0;

    // 255 rules, highest k first, use every interval of the port field
    for (int k = 255; k >= 1; k--) rules.push_back(at_least(k));
    loader.load_fresh(rules, ok);
    if (!ok) return;
    $display("LOAD: 255 rules committed at cycle %0d", env.cif.cycle);
    expect_rows(0, "with 255 boundaries live", free_rows);
    probe_ports(300);

    // The same set less two rules plus port 443 goes in as a fresh build
    rules.delete();
    rules.push_back(at_least(443));
    for (int k = 255; k >= 1; k--) if (k != 100 && k != 200) rules.push_back(at_least(k));
    loader.load_fresh(rules, ok);
    if (!ok) return;
    $display("LOAD: the changed set committed as a fresh build at cycle %0d", env.cif.cycle);
    probe_ports(500);

    // An edit build removes ten rules, whose boundaries leave the shadow while
    // their rows stay with the live generation, then adds boundaries until
    // the free rows are used up. The next add is refused with no_row, well
    // before the field reaches 255 boundaries.
    expect_rows(0, "before the edit", free_rows);
    loader.begin_build(0, ok);
    if (!ok) return;
    for (int s = 0; s < loader.slots && ok; s++)
      if (loader.member[loader.live()][s] && loader.slot_rule[s].dport_lo inside {[10:19]})
        loader.remove(s, ok);
    expect_rows(0, "after ten removes", free_rows);
    if (free_rows > 9) env.fail($sformatf("%0d free rows leave no room to reach no_row", free_rows));
    for (int i = 0; i <= free_rows; i++) begin
      vfw_rule r = at_least(1000 + 8 * i);
      int      slot = loader.free_slot();
      loader.stage(r);
      env.write(RegRuleSlot, 32'(slot));
      loader.command(LOAD_ADD, st);
      if (i < free_rows && st.result != LOAD_OK)
        env.fail($sformatf("edit add %0d of %0d free rows: result %0d", i + 1, free_rows,
                           st.result));
      if (i == free_rows && st.result != LOAD_ERR_NO_ROW)
        env.fail($sformatf("edit add past %0d free rows: result %0d, expected no_row",
                           free_rows, st.result));
      if (st.result == LOAD_OK) begin
        loader.slot_rule[slot] = r;
        loader.member[!loader.live()][slot] = 1;
        added++;
      end
    end
    $display("LOAD: edit build took %0d new boundaries, refused the next", added);
    loader.abort(ok);
    loader.check_free();

    // The set in force is unchanged by the aborted edit
    probe_ports(500);
    finish_traffic();
  endtask
endclass
