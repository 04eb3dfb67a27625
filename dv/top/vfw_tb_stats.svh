// ============================================================================
// vfw_tb_stats.svh : counters, events, control registers and resets
// ============================================================================

`include "vfw_tb_model_stats.svh"

// ============================================================================
// Register map of the register chapter
// ============================================================================

typedef enum int {
  STATS_RO,
  STATS_RW,
  STATS_W1C,
  STATS_WO,
  STATS_STATUS,
  STATS_ROWS
} vfw_stats_access_e;

// Write rules beyond byte strobes and unused bits
typedef enum int {
  STATS_PLAIN,
  STATS_ZONE,
  STATS_CTRL,
  STATS_ACTION,
  STATS_MISS_CAP,
  STATS_HASH_KEY
} vfw_stats_rule_e;

typedef struct {
  bit [15:0]         addr;
  string             name;
  vfw_stats_access_e access;
  bit [31:0]         reset;
  bit [31:0]         writable;
  vfw_stats_rule_e   rule;
} vfw_stats_reg_t;

localparam bit [15:0] StatsCtrl          = 16'h0010;
localparam bit [15:0] StatsStatus        = 16'h0014;
localparam bit [15:0] StatsIrqStatus     = 16'h0018;
localparam bit [15:0] StatsIrqEnable     = 16'h001C;
localparam bit [15:0] StatsBufFree       = 16'h0028;
localparam bit [15:0] StatsTickDivider   = 16'h0030;
localparam bit [15:0] StatsOccupancy     = 16'h0034;
localparam bit [15:0] StatsHashKey       = 16'h0300;
localparam bit [15:0] StatsTimeout       = 16'h0340;
localparam bit [15:0] StatsTokenRate     = 16'h0380;
localparam bit [15:0] StatsTokenBurst    = 16'h03C0;
localparam bit [15:0] StatsLoadCmd       = 16'h0400;
localparam bit [15:0] StatsLoadStatus    = 16'h0404;
localparam bit [15:0] StatsLoadFree      = 16'h0460;
localparam bit [15:0] StatsEventMask     = 16'h0500;
localparam bit [15:0] StatsEventDrops    = 16'h0504;
localparam bit [15:0] StatsCounters      = 16'h1000;
localparam bit [15:0] StatsRuleRetired   = 16'h3FF0;
localparam bit [15:0] StatsRuleCounters  = 16'h4000;

localparam int        StatsIrqHostCut    = 0;
localparam int        StatsIrqEventDrop  = 1;

// Revalidating commits of top-drop-revalidated
localparam int        StatsRevalidateRounds = 4;

// ============================================================================
// Tests
// ============================================================================

class vfw_stats_tests extends vfw_lookup_tests;
  vfw_stats_model stats;
  vfw_stats_reg_t map[$];
  int             map_index[bit [15:0]];
  // Flows of the revalidating commits and the flag that stops their traffic.
  // Class members, since Verilator copies a task's locals into a fork.
  vfw_flow        doomed_flows[$];
  vfw_flow        kept_flows[$];
  bit             walk_streaming;

  function new(vfw_env env);
    super.new(env);
    stats = new(env.model);
  endfunction

  task run(string name);
    env.test_name = name;
    case (name)
      "rule_counters":        rule_counters();
      "rule_counter_burst":   rule_counter_burst();
      "rule_counter_reuse":   rule_counter_reuse();
      "rule_counter_retired": rule_counter_retired();
      "event_fields":         event_fields();
      "event_mask":           event_mask();
      "event_flood":          event_flood();
      "event_delete":         event_delete();
      "control":              control();
      "reset_stats":          reset_stats();
      "drop_reasons":         drop_reasons();
      "drop_revalidated":     drop_revalidated();
      default: begin
        super.run(name);
        return;
      end
    endcase
    env.finish();
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task stats_start(vfw_zone_mode_e mode);
    need_table(mode);
    stats.reset_cycle = env.sb.accept_from - 3;
  endtask

  // A rule for the first frame of one flow, and only that flow
  function vfw_rule flow_rule(vfw_flow fl, vfw_action_e action = ACT_FORWARD);
    vfw_rule r = new();
    r.proto_value = fl.tcp ? ProtoTcp : ProtoUdp;
    r.proto_mask  = 8'hff;
    r.flags_value[AclFlagIpv6] = fl.ipv6;
    r.flags_mask[AclFlagIpv6]  = 1;
    r.sport_lo    = fl.l4port[0];
    r.sport_hi    = fl.l4port[0];
    r.dport_lo    = fl.l4port[1];
    r.dport_hi    = fl.l4port[1];
    r.action      = action;
    return r;
  endfunction

  function vfw_rule udp_range_rule(int low, int high, vfw_action_e action);
    vfw_rule r = new();
    r.proto_value = ProtoUdp;
    r.proto_mask  = 8'hff;
    r.dport_lo    = 16'(low);
    r.dport_hi    = 16'(high);
    r.action      = action;
    return r;
  endfunction

  // Fresh build of the rules at the given slots, committed. The counters of
  // a slot are cleared while its ADD runs.
  task load_at(int slots[$], vfw_rule rules[$], output bit ok);
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.begin_build(1, ok);
    foreach (rules[i]) begin
      longint started = env.cif.cycle;
      if (!ok) return;
      loader.add(slots[i], rules[i], ok);
      stats.cleared_at[slots[i]]   = started;
      stats.cleared_done[slots[i]] = env.cif.cycle;
    end
    if (ok) loader.commit(ok);
  endtask

  // A UDP frame of a new key from the port, to the destination port
  int new_key_count;

  function vfw_frame new_udp(int port, int dport, int length = 60, bit ipv6 = 0,
                             bit [11:0] vid = 0);
    vfw_packet pkt = gen.base(length, vid != 0 ? 1 : 0, vid);
    new_key_count++;
    pkt.protocol = ProtoUdp;
    pkt.l3       = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.src_addr = ipv6 ? {16'h2001, 16'h0db8, 16'h0077, 16'(port), 64'(new_key_count)}
                        : {96'h0, 8'd172, 8'(16 + port), 16'(new_key_count)};
    pkt.dst_addr = ipv6 ? {16'h2001, 16'h0db8, 16'h0078, 80'h1} : {96'h0, 32'hac1e_0001};
    pkt.src_port = 16'(30000 + new_key_count % 30000);
    pkt.dst_port = 16'(dport);
    if (vid != 0) pkt.tag_tpid[0] = 16'h8100;
    return pkt.build(port);
  endfunction

  // A segment with no flag set, which every TCP state refuses
  function vfw_frame no_flags(vfw_flow fl, int side, int length = 60);
    vfw_packet pkt = fl.packet(side, length < fl.min_length() ? fl.min_length() : length);
    pkt.tcp_flags = 8'h00;
    pkt.seq       = fl.next_seq[side];
    pkt.ack       = fl.isn[1-side] + 1;
    pkt.payload   = 0;
    return pkt.build(fl.port_of(side));
  endfunction

  // ==========================================================================
  // Rule counter reads
  // ==========================================================================

  function bit [15:0] rule_addr(int index, bit bytes);
    if (index == StatsRetired) return StatsRuleRetired + (bytes ? 16'h8 : 16'h0);
    return StatsRuleCounters + 16'(16 * index) + (bytes ? 16'h8 : 16'h0);
  endfunction

  task read_rule(int index, bit bytes, output longint value);
    bit [31:0] low, high;
    env.read(rule_addr(index, bytes), low);
    env.read(rule_addr(index, bytes) + 16'd4, high);
    value = {high, low};
  endtask

  // Every pair against the model after the traffic has drained
  task check_rule_counters(string when);
    longint packets_low[StatsPairs], packets_high[StatsPairs];
    longint bytes_low[StatsPairs], bytes_high[StatsPairs];
    longint packets, bytes;
    longint total_packets = 0;
    int     used = 0;
    int     open = 0;
    int     wrong = 0;
    stats.bounds(env.sb, packets_low, packets_high, bytes_low, bytes_high);
    for (int i = 0; i < StatsPairs; i++) begin
      if (i < StatsRetired && i >= VfwCfgDefault.rules) continue;
      read_rule(i, 0, packets);
      read_rule(i, 1, bytes);
      if (packets_high[i] > 0) used++;
      if (packets_high[i] != packets_low[i]) open++;
      total_packets += packets;
      if (packets < packets_low[i] || packets > packets_high[i] || bytes < bytes_low[i] ||
          bytes > bytes_high[i]) begin
        wrong++;
        if (wrong <= 20)
          env.fail($sformatf("%s: rule %0s packets %0d bytes %0d, model %0d to %0d packets, %0d to %0d bytes",
                             when, i == StatsRetired ? "retired" : $sformatf("%0d", i), packets,
                             bytes, packets_low[i], packets_high[i], bytes_low[i],
                             bytes_high[i]));
      end
    end
    $display("RULE_COUNTERS: %s %0d pairs with frames, %0d of them open, %0d packets counted, %0d pairs wrong",
             when, used, open, total_packets, wrong);
  endtask

  // Reads taken during traffic, checked once every frame has been resolved
  typedef struct {
    int     index;
    bit     bytes;
    longint asked;
    longint answered;
    longint value;
    bit [31:0] high;
  } vfw_stats_read_t;

  vfw_stats_read_t traffic_reads[$];
  bit              reading;

  task read_during_traffic(int candidates[$]);
    while (reading) begin
      vfw_stats_read_t rd;
      bit [31:0]       low;
      rd.index = candidates[$urandom_range(0, candidates.size() - 1)];
      rd.bytes = $urandom_range(0, 1);
      rd.asked = env.cif.cycle;
      env.read(rule_addr(rd.index, rd.bytes), low);
      rd.answered = env.cif.cycle;
      env.read(rule_addr(rd.index, rd.bytes) + 16'd4, rd.high);
      rd.value = {rd.high, low};
      traffic_reads.push_back(rd);
      env.cycles($urandom_range(0, 40));
    end
  endtask

  task check_traffic_reads();
    int wrong = 0;
    int tightened = 0;
    int at_bound = 0;
    foreach (traffic_reads[r]) begin
      longint low, high;
      stats.read_bounds(env.sb, traffic_reads[r].index, traffic_reads[r].bytes,
                        traffic_reads[r].asked, traffic_reads[r].answered, low, high);
      // Reads whose upper bound the retirement rule lowered, and of those
      // the ones that returned it
      if (stats.retire_bounds) begin
        longint loose_low, loose_high;
        stats.retire_bounds = 0;
        stats.read_bounds(env.sb, traffic_reads[r].index, traffic_reads[r].bytes,
                          traffic_reads[r].asked, traffic_reads[r].answered, loose_low,
                          loose_high);
        stats.retire_bounds = 1;
        if (high < loose_high) begin
          tightened++;
          if (traffic_reads[r].value == high) at_bound++;
        end
      end
      if (traffic_reads[r].value < low || traffic_reads[r].value > high) begin
        wrong++;
        if (wrong <= 10)
          env.fail($sformatf("rule %0d %s read at cycle %0d gave %0d, frames released by then %0d to %0d",
                             traffic_reads[r].index, traffic_reads[r].bytes ? "bytes" : "packets",
                             traffic_reads[r].asked, traffic_reads[r].value, low, high));
        if (wrong <= 10)
          $display("RULE_COUNTERS: latest frame counted for certain: %s",
                   stats.latest_counted(env.sb, traffic_reads[r].index, traffic_reads[r].asked));
      end
    end
    $display("RULE_COUNTERS: %0d reads during traffic, %0d outside the model's bounds (%s, %s)",
             traffic_reads.size(), wrong,
             stats.sent_only ? "frames sent before the read" : "frames released before the read",
             stats.retire_bounds ? "none that retired after the answer" :
                                   "any begun before the answer");
    if (stats.retire_bounds)
      $display("RULE_COUNTERS: %0d reads with an upper bound lowered by the retirement rule, %0d of them at that bound",
               tightened, at_bound);
    if (traffic_reads.size() < 20) env.fail("fewer than 20 counter reads during traffic");
  endtask

  // ==========================================================================
  // Per-rule counters at line rate on both ports
  // ==========================================================================

  // 32 flows, each opened by its own rule. Half of the rules sit in counter
  // bank 0 (slot a multiple of 4), the rest at random slots.
  int flow_slot[$];
  int allow_slot;
  int deny_slot;

  task counter_setup(output bit ok);
    vfw_rule rules[$];
    int      slots[$];
    int      bank_zero[$];
    int      others[$];
    stats_start(ZONE_STATEFUL);
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++)
        for (int i = 0; i < 4; i++) flows.push_back(new_flow(kind[0], kind[1], p, i));
    for (int s = 0; s < VfwCfgDefault.rules; s += 4) bank_zero.push_back(s);
    for (int s = 0; s < VfwCfgDefault.rules; s++) if (s % 4 != 0) others.push_back(s);
    bank_zero.shuffle();
    others.shuffle();
    flow_slot.delete();
    foreach (flows[i]) begin
      int slot = (i % 2 == 0) ? bank_zero.pop_front() : others.pop_front();
      flow_slot.push_back(slot);
      slots.push_back(slot);
      rules.push_back(flow_rule(flows[i]));
    end
    allow_slot = others.pop_front();
    deny_slot  = bank_zero.pop_front();
    slots.push_back(allow_slot);
    rules.push_back(udp_range_rule(6000, 6999, ACT_FORWARD));
    slots.push_back(deny_slot);
    rules.push_back(udp_range_rule(7000, 7999, ACT_DROP));
    load_at(slots, rules, ok);
    if (!ok) return;
    open_flows(flows);
    foreach (flows[i])
      if (!established(flows[i])) begin
        env.fail($sformatf("flow %0d not established in the model", i));
        ok = 0;
      end
  endtask

  // A frame of a flow side that sends on the port, or null when none fits
  function vfw_frame side_frame(vfw_flow fl, int port, int length);
    int side = (fl.orig_port == port) ? 0 : 1;
    if (fl.min_length() > length) return null;
    return fl.data(side, length);
  endfunction

  task rule_counters();
    bit      ok;
    int      candidates[$];
    int      frames = plusarg_int("FRAMES", 1500);
    vfw_flow one;
    // A frame counts once its window entry retires (register chapter,
    // section 4.6), so with +SENT_ONLY=1 only frames whose last TX beat came
    // before the read, and dropped frames ahead of them, are taken as surely
    // counted. Without it every frame released before the read is, which
    // the section does not promise. With +RETIRE=1 a read may not include a
    // frame that cannot have retired by its answer either.
    stats.sent_only     = plusarg_int("SENT_ONLY", 0) != 0;
    stats.retire_bounds = plusarg_int("RETIRE", 0) != 0;
    counter_setup(ok);
    if (!ok) return;
    foreach (flow_slot[i]) candidates.push_back(flow_slot[i]);
    candidates.push_back(allow_slot);
    candidates.push_back(deny_slot);
    reading = 1;
    fork
      read_during_traffic(candidates);
    join_none

    // One rule from both ports at once: a UDP IPv4 flow in both directions
    foreach (flows[i]) if (!flows[i].tcp && !flows[i].ipv6) one = flows[i];
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) env.send(p, side_frame(one, p, 60));
    env.drain(200);

    // Rules of bank 0 only, mixed sizes
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f;
        do f = side_frame(flows[2 * $urandom_range(0, flows.size() / 2 - 1)], p,
                          gen.random_length(80));
        while (f == null);
        env.send(p, f);
      end
    env.drain(200);

    // Every rule, misses every tenth frame, errored and refused segments
    for (int i = 0; i < frames; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f;
        int       pick = $urandom_range(0, 19);
        if (pick == 0) f = new_udp(p, $urandom_range(6000, 6999));
        else if (pick == 1) f = new_udp(p, $urandom_range(7000, 7999), $urandom_range(60, 300));
        else begin
          vfw_flow fl;
          do begin
            fl = flows[$urandom_range(0, flows.size() - 1)];
            f = side_frame(fl, p, gen.random_length(70));
          end while (f == null);
          if (pick == 2 && !fl.tcp && f.length() <= ParseDepth) f.error = 1;
          if (pick == 3 && fl.tcp) f = no_flags(fl, fl.orig_port == p ? 0 : 1);
        end
        env.send(p, f);
      end
    env.drain(200);
    reading = 0;
    env.cycles(200);
    finish_traffic();
    print_outcomes("RULE_COUNTERS");
    check_rule_counters("after line-rate traffic");
    check_traffic_reads();
  endtask

  // ==========================================================================
  // Bursts of dropped frames of distinct bank-0 rules from both windows
  // ==========================================================================

  // Each round puts eight misses at the head of both windows and 40 refused
  // TCP segments of 16 flows behind them. The misses wait for the ACL in turn, so both
  // windows hold a backlog of drops when the last miss is decided, and both
  // release it at once. Port 0 uses the flows it originates and port 1 its
  // own, so the two ports hit distinct rules of bank 0.
  task rule_counter_burst();
    bit      ok;
    vfw_rule rules[$];
    int      slots[$];
    vfw_flow mine[Ports][$];
    int      rounds = plusarg_int("ROUNDS", 40);
    stats_start(ZONE_STATEFUL);
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 16; i++) begin
        vfw_flow fl = new_flow(1, 0, p, i);
        flows.push_back(fl);
        mine[p].push_back(fl);
        slots.push_back(4 * (16 * p + i) + 4);
        rules.push_back(flow_rule(fl));
      end
    allow_slot = 1;
    slots.push_back(allow_slot);
    rules.push_back(udp_range_rule(6000, 6999, ACT_FORWARD));
    load_at(slots, rules, ok);
    if (!ok) return;
    open_flows(flows);
    for (int round = 0; round < rounds; round++) begin
      for (int k = 0; k < 8; k++)
        for (int p = 0; p < Ports; p++) env.send(p, new_udp(p, 6000 + round));
      for (int k = 0; k < 40; k++)
        for (int p = 0; p < Ports; p++) env.send(p, no_flags(mine[p][k % 16], 0));
      env.drain(100);
    end
    finish_traffic();
    print_outcomes("RULE_COUNTERS");
    check_rule_counters("after drop bursts");
  endtask

  // ==========================================================================
  // Counters of a slot cleared when the loader places a rule in it
  // ==========================================================================

  task reuse_traffic(int base_port, int per_rule);
    for (int k = 0; k < 8; k++)
      for (int i = 0; i < per_rule; i++) begin
        vfw_frame f = new_udp(i % 2, base_port + k, $urandom_range(60, 400));
        f.min_period = 20;
        env.send(i % 2, f);
      end
    // A forwarded frame last on each port shows that the frames before it
    // were released
    for (int p = 0; p < Ports; p++) begin
      vfw_frame f = new_udp(p, 6100);
      f.min_period = 20;
      env.send(p, f);
    end
    env.drain(200);
  endtask

  task rule_counter_reuse();
    bit      ok;
    vfw_rule set_a[$], set_b[$], set_c[$];
    int      slots_a[$], slots_b[$];
    longint  kept[8][2];
    stats_start(ZONE_STATEFUL);
    for (int k = 0; k < 8; k++) begin
      vfw_action_e action = vfw_action_e'(k % 3);
      slots_a.push_back(4 * k + k % 4);
      slots_b.push_back(100 + k);
      set_a.push_back(udp_range_rule(6000 + k, 6000 + k, action));
      set_b.push_back(udp_range_rule(6000 + k, 6000 + k, action));
      set_c.push_back(udp_range_rule(6000 + k, 6000 + k, vfw_action_e'((k + 1) % 3)));
    end
    set_a.push_back(udp_range_rule(6100, 6100, ACT_FORWARD));
    slots_a.push_back(500);
    set_b.push_back(udp_range_rule(6100, 6100, ACT_FORWARD));
    slots_b.push_back(501);
    set_c.push_back(udp_range_rule(6100, 6100, ACT_FORWARD));
    env.sb.allow_host_cut = 1;
    load_at(slots_a, set_a, ok);
    if (!ok) return;
    reuse_traffic(6000, 12);
    check_rule_counters("under set A");

    // Set B elsewhere: the slots of A leave both generations but keep counts
    load_at(slots_b, set_b, ok);
    if (!ok) return;
    reuse_traffic(6000, 10);
    check_rule_counters("under set B, A's slots free");
    for (int k = 0; k < 8; k++) begin
      read_rule(slots_a[k], 0, kept[k][0]);
      read_rule(slots_a[k], 1, kept[k][1]);
      if (kept[k][0] == 0 && k % 3 != 2)
        env.fail($sformatf("slot %0d counted nothing under set A", slots_a[k]));
    end

    // Set C into A's slots: each ADD clears its slot, and only its slot
    loader.begin_build(1, ok);
    for (int k = 0; ok && k < 8; k++) begin
      longint packets, bytes;
      stats.cleared_at[slots_a[k]] = env.cif.cycle;
      loader.add(slots_a[k], set_c[k], ok);
      stats.cleared_done[slots_a[k]] = env.cif.cycle;
      read_rule(slots_a[k], 0, packets);
      read_rule(slots_a[k], 1, bytes);
      if (packets != 0 || bytes != 0)
        env.fail($sformatf("slot %0d holds %0d packets and %0d bytes after an ADD placed a rule in it",
                           slots_a[k], packets, bytes));
      if (k < 7) begin
        read_rule(slots_a[k+1], 0, packets);
        if (packets != kept[k+1][0])
          env.fail($sformatf("slot %0d changed from %0d to %0d packets on the ADD of slot %0d",
                             slots_a[k+1], kept[k+1][0], packets, slots_a[k]));
      end
    end
    if (ok) begin
      int slot = loader.free_slot();
      stats.cleared_at[slot] = env.cif.cycle;
      loader.add(slot, set_c[8], ok);
      stats.cleared_done[slot] = env.cif.cycle;
    end
    if (ok) loader.commit(ok);
    if (!ok) return;
    reuse_traffic(6000, 9);
    finish_traffic();
    check_rule_counters("under set C in A's slots");
  endtask

  // ==========================================================================
  // Connections of a removed rule count against the retired-rule pair
  // ==========================================================================

  // The model retires a connection whose rule left the set in force once
  // LOAD_STATUS shows the keep commit drained, as the commit walk does
  function void retire_connections();
    foreach (env.model.conns[key]) begin
      vfw_conn c = env.model.conns[key];
      bit      member = 0;
      if (c.stateless) continue;
      foreach (env.model.rule_slot[env.model.generation][i])
        if (env.model.rule_slot[env.model.generation][i] == c.rule) member = 1;
      if (c.rule_valid && !member) begin
        c.rule       = 1023;
        c.rule_valid = 0;
      end
      c.generation = env.model.generation;
      c.epoch      = env.model.commits_made;
    end
  endfunction

  task retired_hits(int count);
    for (int i = 0; i < count; i++)
      for (int p = 0; p < Ports; p++) begin
        vfw_frame f = hit_frame(p, $urandom_range(60, 300));
        f.min_period = 12;
        env.send(p, f);
      end
    env.drain(200);
  endtask

  task rule_counter_retired();
    bit      ok;
    vfw_rule flow_set[$];
    int      slots[$];
    vfw_rule rules[$];
    stats_start(ZONE_STATEFUL);
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_STATEFUL, ACT_DROP, 1);
    env.sb.allow_host_cut = 1;
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int i = 0; i < 4; i++) flows.push_back(new_flow(0, i % 2, p, i));
    foreach (flows[i]) begin
      slots.push_back(8 + i);
      rules.push_back(flow_rule(flows[i]));
    end
    slots.push_back(40);
    rules.push_back(allow_all());
    load_at(slots, rules, ok);
    if (!ok) return;
    open_flows(flows);
    retired_hits(100);
    check_rule_counters("before the keep commit");

    // A keep commit of a set without the flows' rules
    env.set_ctrl(0, 0);
    slots.delete();
    rules.delete();
    slots.push_back(41);
    rules.push_back(allow_all());
    load_at(slots, rules, ok);
    if (!ok) return;
    retire_connections();
    retired_hits(150);
    check_rule_counters("after the keep commit");

    // The old slots placed again: cleared, and the retired pair counts on
    slots.delete();
    rules.delete();
    for (int i = 0; i < 8; i++) begin
      slots.push_back(8 + i);
      rules.push_back(udp_range_rule(6000 + i, 6000 + i, ACT_FORWARD));
    end
    slots.push_back(42);
    rules.push_back(allow_all());
    load_at(slots, rules, ok);
    if (!ok) return;
    retire_connections();
    retired_hits(150);
    finish_traffic();
    check_rule_counters("after the old slots were placed again");
  endtask

  // ==========================================================================
  // Event records: create and deny, every field
  // ==========================================================================

  function vfw_frame syn_to(int port, bit ipv6, int dport);
    vfw_packet pkt = new();
    new_key_count++;
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = ipv6 ? {16'h2001, 16'h0db8, 16'h0066, 16'(port), 64'(new_key_count)}
                         : {96'h0, 8'd172, 8'(20 + port), 16'(new_key_count)};
    pkt.dst_addr  = ipv6 ? {16'h2001, 16'h0db8, 16'h0099, 80'h5} : {96'h0, 32'hac63_0005};
    pkt.src_port  = 16'(1024 + new_key_count % 50000);
    pkt.dst_port  = 16'(dport);
    pkt.tcp_flags = 8'h02;
    pkt.seq       = $urandom();
    pkt.frame_len = 80;
    return pkt.build(port);
  endfunction

  task check_events(string tag);
    env.model.settle(longint'(1) << 62);
    env.errors += stats.check_events(env.sb, tag);
  endtask

  // Forget the records and expectations checked so far
  function void events_checked();
    env.sb.event_frames.delete();
    stats.expected.delete();
  endfunction

  task event_fields();
    bit      ok;
    vfw_rule rules[$];
    int      slots[$];
    stats_start(ZONE_STATEFUL);
    // Zone 1 (VLAN 100) forwards what no rule matches
    env.set_zone(1, ZONE_STATEFUL, ACT_DROP, 0, ACT_FORWARD);
    for (int p = 0; p < Ports; p++) env.set_vlan(p, 0, 1, 12'd100, 4'd1);
    slots = '{3, 9, 17, 30, 513};
    rules.push_back(udp_range_rule(4789, 4789, ACT_FORWARD));
    rules.push_back(udp_range_rule(7000, 7999, ACT_DROP));
    begin
      vfw_rule tcp_web = new();
      vfw_rule tcp_ssh = new();
      tcp_web.proto_value = ProtoTcp;
      tcp_web.proto_mask  = 8'hff;
      tcp_web.dport_lo    = 16'd443;
      tcp_web.dport_hi    = 16'd443;
      tcp_ssh.proto_value = ProtoTcp;
      tcp_ssh.proto_mask  = 8'hff;
      tcp_ssh.dport_lo    = 16'd22;
      tcp_ssh.dport_hi    = 16'd22;
      tcp_ssh.action      = ACT_DROP;
      rules.push_front(tcp_web);
      rules.push_back(tcp_ssh);
    end
    rules.push_back(udp_range_rule(5000, 5999, ACT_PUNT));
    // slot order: 3 tcp 443, 9 udp 4789, 17 udp deny, 30 tcp 22 deny, 513 punt
    load_at(slots, rules, ok);
    if (!ok) return;

    for (int half = 0; half < 2; half++) begin
      // Creates: flows of both families opened from both ports
      flows.delete();
      for (int p = 0; p < Ports; p++)
        for (int kind = 0; kind < 4; kind++)
          flows.push_back(new_flow(kind[0], kind[1], p, 4 * half + kind));
      open_flows(flows);

      // Denies by rule and by no rule, creates by no rule and by punt,
      // a SYN lost to an FCS error and then sent again
      for (int i = 0; i < 24; i++) begin
        int       p = i % 2;
        bit       ipv6 = (i / 2) % 2;
        vfw_frame f;
        case (i % 6)
          0, 1: f = new_udp(p, 7000 + i, 60 + 20 * i, ipv6);
          2:    f = syn_to(p, ipv6, 22);
          3:    f = new_udp(p, 9, 80, ipv6);
          4:    f = new_udp(p, 9, 80, ipv6, 12'd100);
          default: f = new_udp(p, 5000 + i, 90, ipv6);
        endcase
        send_spaced(f, 60);
      end
      begin
        vfw_frame f = syn_to(0, 0, 443);
        vfw_frame again = f.copy();
        f.error = 1;
        send_spaced(f, 60);
        send_spaced(again, 60);
      end
      env.drain(200);
      // The second half runs past the first tick at the reset divider
      if (half == 0) while (env.cif.cycle < stats.reset_cycle + 60000) env.cycles(1000);
    end
    finish_traffic();
    check_events("fields");
  endtask

  // ==========================================================================
  // Event mask
  // ==========================================================================

  task set_event_mask(bit [3:0] mask);
    env.model.settle(env.cif.cycle);
    env.write(StatsEventMask, {28'h0, mask});
    stats.event_mask = mask;
    env.cycles(20);
  endtask

  // RX idle and some cycles more, for phases that hold a stream
  task rx_quiet(int cycles);
    while (!(env.rx[0].idle() && env.rx[1].idle())) env.cycles(1);
    env.cycles(cycles);
  endtask

  // Creates and denies, spaced
  task event_mix(int count, int gap = 40);
    for (int i = 0; i < count; i++) begin
      vfw_frame f = (i % 2 == 0) ? new_udp(i % 2, 4789, 60, (i / 2) % 2)
                                 : new_udp(i % 2, 7000 + i % 1000, 60, (i / 2) % 2);
      f.min_period = gap;
      env.send(f.port, f);
    end
    rx_quiet(400);
  endtask

  task event_mask();
    bit        ok;
    vfw_rule   rules[$];
    int        slots[$];
    bit [3:0]  masks[6] = '{4'h2, 4'h8, 4'h0, 4'hF, 4'h4, 4'hE};
    bit [31:0] drops;
    int        required, open;
    stats_start(ZONE_STATEFUL);
    slots = '{5, 6};
    rules.push_back(udp_range_rule(4789, 4789, ACT_FORWARD));
    rules.push_back(udp_range_rule(7000, 7999, ACT_DROP));
    load_at(slots, rules, ok);
    if (!ok) return;
    foreach (masks[m]) begin
      bit [31:0] back;
      set_event_mask(masks[m]);
      env.read(StatsEventMask, back);
      if (back != {28'h0, masks[m]}) env.fail($sformatf("EVENT_MASK reads %08h after %0h", back,
                                                          masks[m]));
      event_mix(24);
      check_events($sformatf("mask %0h", masks[m]));
      events_checked();
    end

    // Masked types are neither sent nor counted when the stream is held
    set_event_mask(4'h8);
    env.events.stall_percent = 100;
    event_mix(60, 24);
    env.model.settle(longint'(1) << 62);
    stats.count_expected(required, open);
    env.read(StatsEventDrops, drops);
    $display("EVENTS: deny only, stream held: %0d records made, EVENT_DROPS %0d", required, drops);
    if (open != 0) env.fail($sformatf("%0d records left open by the model", open));
    if (drops != required - 10)
      env.fail($sformatf("EVENT_DROPS %0d with %0d deny records made and 10 held", drops,
                         required));
    env.events.stall_percent = 0;
    env.cycles(200);
    if (env.sb.event_frames.size() != 10)
      env.fail($sformatf("%0d records came once the stream was ready, 10 were held",
                         env.sb.event_frames.size()));
    events_checked();
    set_event_mask(4'hE);
    finish_traffic();
  endtask

  // ==========================================================================
  // Event stream held not ready under a SYN flood
  // ==========================================================================

  // Port 1 offers a SYN every 5 cycles, within the ACL rate, half of them to
  // a denied port range; port 0 carries hits at line rate. Every SYN makes
  // one record, so the records lost are exactly those made less those
  // received.
  task flood_syns(int count, ref vfw_frame order[$]);
    for (int i = 0; i < count; i++) begin
      vfw_frame syn = tcp(1, $urandom(), $urandom(), 16'($urandom()), 16'($urandom()), 8'h02,
                          $urandom(), 0);
      syn.min_period = 5;
      env.send(1, syn);
      order.push_back(syn);
      if (i % 5 < 4) begin
        vfw_frame hit = hit_frame(0, 60);
        env.send(0, hit);
      end
    end
    rx_quiet(400);
    env.model.settle(longint'(1) << 62);
  endtask

  task event_flood();
    bit          ok;
    vfw_rule     rules[$];
    vfw_rule     deny = new();
    vfw_frame    order[$];
    bit [31:0]   drops, status;
    int          required, open;
    int          floods = plusarg_int("FLOODS", 2000);
    bit          first_keys[string];
    hit_setup(ok);
    if (!ok) return;
    stats.reset_cycle = env.sb.accept_from - 3;
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd0;
    deny.dport_hi    = 16'd32767;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_at('{600, 601}, rules, ok);
    if (!ok) return;
    env.cycles(200);
    check_events("before the flood");
    events_checked();
    env.write(StatsIrqEnable, 32'h2);

    // Held not ready for the whole flood: the first ten records wait in the
    // buffer and every later one is lost
    env.events.stall_percent = 100;
    flood_syns(floods, order);
    stats.resolve_creates(env.sb);
    stats.count_expected(required, open);
    env.read(StatsEventDrops, drops);
    env.read(StatsIrqStatus, status);
    $display("EVENTS: stream held, %0d records made (%0d open), EVENT_DROPS %0d, IRQ_STATUS %08h, irq %0d",
             required, open, drops, status, env.cif.irq);
    if (open != 0) env.fail($sformatf("%0d records left open by the model", open));
    if (drops != required - 10)
      env.fail($sformatf("EVENT_DROPS %0d, records made %0d less 10 held", drops, required));
    if (!status[StatsIrqEventDrop]) env.fail("IRQ_STATUS.event_drop not set after lost records");
    if (env.cif.irq !== 1'b1) env.fail("irq low with event_drop set and enabled");
    // The buffer keeps the first records made. Which of two SYNs close
    // together makes its record first is not stated (a create waits for the
    // insert, a deny does not), so each held record must come from one of
    // the first 20 SYNs.
    for (int i = 0; i < 20 && i < order.size(); i++) begin
      vfw_tb_event early = new();
      early.set_key(env.model.parse(order[i]));
      first_keys[early.key()] = 1;
    end
    env.events.stall_percent = 0;
    env.cycles(300);
    if (env.sb.event_frames.size() != 10)
      env.fail($sformatf("%0d records came once the stream was ready, 10 were held",
                         env.sb.event_frames.size()));
    foreach (env.sb.event_frames[r]) begin
      vfw_tb_event got = vfw_tb_event::decode(env.sb.event_frames[r]);
      if (!first_keys.exists(got.key()))
        env.fail($sformatf("held record %0d is %s, not of the first 20 SYNs", r, got.describe()));
    end
    // Every record past the held ones was lost, so none is required here
    foreach (stats.expected[i]) begin
      stats.expected[i].optional = 1;
      stats.expected[i].frame    = null;
    end
    env.errors += stats.check_events(env.sb, "held flood");
    events_checked();

    // Cleared by a write of 1, and set again by the next lost record
    env.write(StatsIrqStatus, 32'h2);
    env.cycles(3);
    env.read(StatsIrqStatus, status);
    if (status[StatsIrqEventDrop] || env.cif.irq !== 1'b0)
      env.fail($sformatf("IRQ_STATUS %08h irq %0d after clearing event_drop", status,
                         env.cif.irq));

    // Stream ready half the time: records lost are made less received
    env.events.stall_percent = 50;
    order.delete();
    flood_syns(floods, order);
    env.events.stall_percent = 0;
    env.cycles(300);
    stats.resolve_creates(env.sb);
    begin
      bit [31:0] total;
      stats.count_expected(required, open);
      env.read(StatsEventDrops, total);
      $display("EVENTS: stream half ready, %0d records made, %0d received, EVENT_DROPS %0d more",
               required, env.sb.event_frames.size(), total - drops);
      if (open != 0) env.fail($sformatf("%0d records left open by the model", open));
      if (total - drops != required - env.sb.event_frames.size())
        env.fail($sformatf("EVENT_DROPS rose by %0d, records made %0d less %0d received",
                           total - drops, required, env.sb.event_frames.size()));
    end
    env.read(StatsIrqStatus, status);
    if (!status[StatsIrqEventDrop]) env.fail("IRQ_STATUS.event_drop not set again");
    foreach (stats.expected[i]) begin
      stats.expected[i].optional = 1;
      stats.expected[i].frame    = null;
    end
    env.errors += stats.check_events(env.sb, "half-ready flood");
    events_checked();
    env.check_counters();
  endtask

  // ==========================================================================
  // Delete events: revalidation, flush, TCP close and idle
  // ==========================================================================

  // Expect one delete of each connection listed. One whose create record
  // never came may or may not be deleted with a record.
  function void expect_deletes(vfw_conn list[$], bit [3:0] reason);
    foreach (list[i]) begin
      vfw_tb_event probe = new();
      bit [3:0]    why = reason;
      probe.set_key(list[i].orig_desc);
      if (reason == StatsDeleteIdle && list[i].state inside {TCP_TIME_WAIT, TCP_CLOSED})
        why = StatsDeleteTcpClose;
      stats.deleted(list[i], why, env.cif.cycle, !stats.created_keys.exists(probe.key()));
    end
  endfunction

  function void live_connections(ref vfw_conn list[$], ref string keys[$]);
    list.delete();
    keys.delete();
    foreach (env.model.conns[key]) begin
      list.push_back(env.model.conns[key]);
      keys.push_back(key);
    end
  endfunction

  task event_delete();
    bit      ok;
    vfw_rule rules[$];
    vfw_rule deny_udp;
    vfw_conn live[$];
    vfw_conn doomed[$];
    string   keys[$];
    stats_start(ZONE_STATEFUL);
    rules.push_back(allow_all());
    load_at('{0}, rules, ok);
    if (!ok) return;

    // Revalidation denies the UDP flows and keeps the TCP ones
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++) flows.push_back(new_flow(kind[0], kind[1], p, kind));
    open_flows(flows);
    env.set_ctrl(0, 1);
    deny_udp = udp_range_rule(0, 65535, ACT_DROP);
    rules.delete();
    rules.push_back(deny_udp);
    rules.push_back(allow_all());
    env.model.settle(longint'(1) << 62);
    check_events("flows opened");
    events_checked();
    live_connections(live, keys);
    load_at('{1, 2}, rules, ok);
    if (!ok) return;
    foreach (keys[i]) if (!env.model.conns.exists(keys[i])) doomed.push_back(live[i]);
    if (doomed.size() == 0) env.fail("the revalidating commit denied no connection");
    expect_deletes(doomed, StatsDeleteRevalidate);
    env.cycles(2000);
    check_events("revalidate");
    events_checked();

    // Flush: every connection left
    env.model.flushing = 1;
    env.model.settle(longint'(1) << 62);
    live_connections(live, keys);
    expect_deletes(live, StatsDeleteFlush);
    env.set_ctrl(0, 1, OVERFLOW_REFUSE, 1);
    env.wait_table_ready(TableInitCycles, ok);
    env.model.flush_done();
    if (!ok) env.fail("table not ready after the flush");
    env.cycles(500);
    check_events("flush");
    events_checked();

    // Idle and TCP close: short ticks and timeouts, one TCP flow closed by
    // FIN and one by RST, the rest left idle
    rules.delete();
    rules.push_back(allow_all());
    load_at('{3}, rules, ok);
    if (!ok) return;
    flows.delete();
    for (int p = 0; p < Ports; p++)
      for (int kind = 0; kind < 4; kind++) flows.push_back(new_flow(kind[0], kind[1], p, 8 + kind));
    open_flows(flows);
    begin
      vfw_flow  fin_flow, rst_flow;
      vfw_packet pkt;
      foreach (flows[i]) if (flows[i].tcp && !flows[i].ipv6) begin
        if (fin_flow == null) fin_flow = flows[i];
        else if (rst_flow == null) rst_flow = flows[i];
      end
      // FIN both ways and the last ACK: time_wait
      pkt = fin_flow.packet(0, fin_flow.min_length());
      pkt.tcp_flags = 8'h11;
      pkt.seq = fin_flow.next_seq[0];
      pkt.ack = fin_flow.next_seq[1];
      send_spaced(pkt.build(fin_flow.port_of(0)));
      pkt = fin_flow.packet(1, fin_flow.min_length());
      pkt.tcp_flags = 8'h11;
      pkt.seq = fin_flow.next_seq[1];
      pkt.ack = fin_flow.next_seq[0] + 1;
      send_spaced(pkt.build(fin_flow.port_of(1)));
      pkt = fin_flow.packet(0, fin_flow.min_length());
      pkt.tcp_flags = 8'h10;
      pkt.seq = fin_flow.next_seq[0] + 1;
      pkt.ack = fin_flow.next_seq[1] + 1;
      send_spaced(pkt.build(fin_flow.port_of(0)));
      pkt = rst_flow.packet(1, rst_flow.min_length());
      pkt.tcp_flags = 8'h04;
      pkt.seq = rst_flow.next_seq[1];
      send_spaced(pkt.build(rst_flow.port_of(1)));
    end
    env.drain(200);
    env.model.settle(longint'(1) << 62);
    check_events("flows opened again");
    events_checked();
    live_connections(live, keys);
    expect_deletes(live, StatsDeleteIdle);
    stats.check_time = 0;
    env.write(StatsTickDivider, 32'd8);
    for (int s = 0; s < 8; s++) env.write(StatsTimeout + 16'(4 * s), 32'd40);
    env.cycles(12000);
    check_events("idle and TCP close");
    finish_traffic();
  endtask

  // ==========================================================================
  // Control registers: every reset value and write rule
  // ==========================================================================

  function void add_reg(bit [15:0] addr, string name, vfw_stats_access_e access,
                        bit [31:0] reset_value, bit [31:0] writable = 0,
                        vfw_stats_rule_e rule = STATS_PLAIN);
    vfw_stats_reg_t r = '{addr: addr, name: name, access: access, reset: reset_value,
                          writable: writable, rule: rule};
    map_index[addr] = map.size();
    map.push_back(r);
  endfunction

  function void build_map();
    bit [31:0] hash_reset[4] = '{32'h9E3779B9, 32'h7F4A7C15, 32'h85EBCA6B, 32'hC2B2AE35};
    bit [31:0] timeout_reset[8] = '{5, 3600, 60, 10, 30, 180, 30, 300};
    int        rules = VfwCfgDefault.rules;
    int        ways = VfwCfgDefault.buckets * 4;
    map.delete();
    map_index.delete();
    add_reg(16'h0000, "ID", STATS_RO, 32'h5646_5701);
    add_reg(16'h0004, "CONFIG_RULES", STATS_RO, rules);
    add_reg(16'h0008, "CONFIG_SLOTS", STATS_RO, ways);
    add_reg(StatsCtrl, "CTRL", STATS_RW, 0, 32'h0000_000F, STATS_CTRL);
    add_reg(StatsStatus, "STATUS", STATS_STATUS, 0);
    add_reg(StatsIrqStatus, "IRQ_STATUS", STATS_W1C, 0);
    add_reg(StatsIrqEnable, "IRQ_ENABLE", STATS_RW, 0, 32'h7);
    add_reg(16'h0020, "BUF_RESERVE0", STATS_RW, VfwCfgDefault.reserve_pages, 32'h3FF);
    add_reg(16'h0024, "BUF_RESERVE1", STATS_RW, VfwCfgDefault.reserve_pages, 32'h3FF);
    add_reg(StatsBufFree, "BUF_FREE", STATS_RO, 512);
    add_reg(StatsTickDivider, "TICK_DIVIDER", STATS_RW, 57500, 32'hFFFF);
    add_reg(StatsOccupancy, "OCCUPANCY", STATS_RO, 0);
    for (int z = 0; z < Zones; z++)
      add_reg(16'h0100 + 16'(4 * z), $sformatf("ZONE_CFG[%0d]", z), STATS_RW, 32'h10, 32'h7F,
              STATS_ZONE);
    for (int i = 0; i < 16; i++) begin
      add_reg(16'h0200 + 16'(4 * i), $sformatf("VLAN_MAP0[%0d]", i), STATS_RW, 0, 32'h800F_0FFF);
      add_reg(16'h0240 + 16'(4 * i), $sformatf("VLAN_MAP1[%0d]", i), STATS_RW, 0, 32'h800F_0FFF);
    end
    add_reg(16'h0280, "ZONE_DEFAULTS", STATS_RW, 0, 32'hFFFF);
    for (int k = 0; k < 4; k++)
      add_reg(StatsHashKey + 16'(4 * k), $sformatf("HASH_KEY[%0d]", k), STATS_RW, hash_reset[k],
              32'hFFFF_FFFF, STATS_HASH_KEY);
    for (int s = 0; s < 8; s++)
      add_reg(StatsTimeout + 16'(4 * s), $sformatf("TIMEOUT[%0d]", s), STATS_RW,
              timeout_reset[s], 32'hFFFF);
    add_reg(16'h0360, "EVICT_IDLE", STATS_RW, 10, 32'hFFFF);
    add_reg(16'h0364, "RANDOM_THRESHOLD", STATS_RW, ways * 3 / 4, 32'hFFFF);
    add_reg(16'h0368, "MISS_CAP", STATS_RW, 24, 32'h3F, STATS_MISS_CAP);
    for (int z = 0; z < Zones; z++) begin
      add_reg(StatsTokenRate + 16'(4 * z), $sformatf("TOKEN_RATE[%0d]", z), STATS_RW, 32'hFFFF,
              32'hFFFF);
      add_reg(StatsTokenBurst + 16'(4 * z), $sformatf("TOKEN_BURST[%0d]", z), STATS_RW, 32'hFFFF,
              32'hFFFF);
    end
    add_reg(StatsLoadCmd, "LOAD_CMD", STATS_WO, 0);
    add_reg(StatsLoadStatus, "LOAD_STATUS", STATS_RO, 0);
    add_reg(16'h0408, "RULE_SLOT", STATS_RW, 0, 32'h3FF);
    add_reg(16'h040C, "RULE_ACTION", STATS_RW, 0, 32'h7, STATS_ACTION);
    for (int w = 0; w < 4; w++) begin
      add_reg(16'h0410 + 16'(4 * w), $sformatf("RULE_SRC[%0d]", w), STATS_RW, 0, 32'hFFFF_FFFF);
      add_reg(16'h0420 + 16'(4 * w), $sformatf("RULE_SRC_MASK[%0d]", w), STATS_RW, 0,
              32'hFFFF_FFFF);
      add_reg(16'h0430 + 16'(4 * w), $sformatf("RULE_DST[%0d]", w), STATS_RW, 0, 32'hFFFF_FFFF);
      add_reg(16'h0440 + 16'(4 * w), $sformatf("RULE_DST_MASK[%0d]", w), STATS_RW, 0,
              32'hFFFF_FFFF);
    end
    add_reg(16'h0450, "RULE_MISC", STATS_RW, 0, 32'h000F_FF0F);
    add_reg(16'h0454, "RULE_MISC_MASK", STATS_RW, 0, 32'h000F_FF0F);
    add_reg(16'h0458, "RULE_SPORT", STATS_RW, 0, 32'hFFFF_FFFF);
    add_reg(16'h045C, "RULE_DPORT", STATS_RW, 0, 32'hFFFF_FFFF);
    add_reg(StatsLoadFree, "LOAD_FREE", STATS_RO, rules);
    add_reg(16'h0464, "LOAD_ROWS", STATS_ROWS, 0);
    add_reg(StatsEventMask, "EVENT_MASK", STATS_RW, 32'hE, 32'hF);
    add_reg(StatsEventDrops, "EVENT_DROPS", STATS_RO, 0);
    for (int p = 0; p < Ports; p++)
      for (int k = 0; k < 22; k++)
        for (int half = 0; half < 2; half++)
          add_reg(StatsCounters + 16'(16'h200 * p + 8 * k + 4 * half),
                  $sformatf("counter %0d.%0d %s", p, k, half ? "high" : "low"), STATS_RO, 0);
  endfunction

  // Addresses of the per-rule counter window that answer OKAY to a read
  function bit rule_window(bit [15:0] addr);
    if (addr >= StatsRuleRetired && addr < StatsRuleCounters) return 1;
    return addr >= StatsRuleCounters && addr < StatsRuleCounters + 16'(16 * VfwCfgDefault.rules);
  endfunction

  function bit [31:0] apply_write(vfw_stats_reg_t r, bit [31:0] old_value, bit [31:0] data,
                                  bit [3:0] strb, bit table_empty);
    bit [31:0] value = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    value &= r.writable;
    case (r.rule)
      STATS_ZONE:
        for (int f = 0; f < 3; f++) if (value[2*f+:2] == 2'd3) value[2*f+:2] = old_value[2*f+:2];
      STATS_CTRL:   if (value[3:2] == 2'd3) value[3:2] = old_value[3:2];
      STATS_ACTION: if (value[1:0] == 2'd3) value[1:0] = old_value[1:0];
      STATS_MISS_CAP: if (value[5:0] == 0) value = old_value;
      STATS_HASH_KEY: if (!table_empty) value = old_value;
      default: ;
    endcase
    return value;
  endfunction

  // Every mapped register at its reset value. With traffic after the reset
  // the counters and BUF_FREE are left to the scoreboard's check.
  task check_reset_values(string when, bit traffic = 0);
    bit [31:0] data;
    bit [1:0]  resp;
    int        wrong = 0;
    foreach (map[i]) begin
      if (map[i].access == STATS_STATUS || map[i].access == STATS_ROWS) continue;
      if (traffic && (map[i].addr == StatsBufFree || map[i].addr >= StatsCounters)) continue;
      env.axil.read(map[i].addr, data, resp);
      if (resp != 0 || data != map[i].reset) begin
        wrong++;
        if (wrong <= 20)
          env.fail($sformatf("%s: %s reads %08h resp %0d, reset value %08h", when, map[i].name,
                             data, resp, map[i].reset));
      end
    end
    $display("REGISTERS: %s, %0d registers read, %0d not at their reset value", when, map.size(),
             wrong);
  endtask

  // Each read-write register written with random data and strobes
  task check_write_rules();
    bit [31:0] data, back, status;
    bit [1:0]  resp;
    int        wrong = 0;
    env.read(StatsStatus, status);
    foreach (map[i]) begin
      bit [31:0] value = map[i].reset;
      if (map[i].access != STATS_RW) continue;
      for (int n = 0; n < 8; n++) begin
        bit [3:0] strb = (n < 2) ? 4'hF : 4'($urandom());
        data = (n == 0) ? 32'hFFFF_FFFF : (n == 1) ? 32'h0 : $urandom();
        // A flush, and the reserved tick divider 0, are left out here
        if (map[i].rule == STATS_CTRL) data[8] = 0;
        if (map[i].addr == StatsTickDivider && (data[15:0] == 0 || strb[1:0] != 2'b11)) begin
          data[15:0] = 16'(100 + n);
          strb[1:0] = 2'b11;
        end
        env.axil.write(map[i].addr, data, resp, strb);
        value = apply_write(map[i], value, data, strb, status[1]);
        if (map[i].rule == STATS_HASH_KEY && !status[1] && resp != 2'b10) begin
          wrong++;
          env.fail($sformatf("%s written with the table not empty: resp %0d", map[i].name, resp));
        end else if ((map[i].rule != STATS_HASH_KEY || status[1]) && resp != 0) begin
          wrong++;
          env.fail($sformatf("%s write %08h strobes %b: resp %0d", map[i].name, data, strb, resp));
        end
        env.axil.read(map[i].addr, back, resp);
        if (back != value || resp != 0) begin
          wrong++;
          if (wrong <= 20)
            env.fail($sformatf("%s reads %08h after writing %08h with strobes %b, expected %08h",
                               map[i].name, back, data, strb, value));
        end
      end
      // Back to the reset value
      env.axil.write(map[i].addr, map[i].reset, resp);
    end
    $display("REGISTERS: write rules of every read-write register, %0d wrong", wrong);
  endtask

  // Every word address: mapped ones answer OKAY, the rest SLVERR with data 0
  task scan_map();
    bit [31:0] data;
    bit [1:0]  resp;
    int        mapped = 0;
    int        unmapped = 0;
    int        wrong = 0;
    for (int a = 0; a < 65536; a += 4) begin
      bit [15:0] addr = 16'(a);
      bit        known = map_index.exists(addr) || rule_window(addr);
      env.axil.read(addr, data, resp);
      if (known) begin
        mapped++;
        if (resp != 0) begin
          wrong++;
          if (wrong <= 20) env.fail($sformatf("read 0x%04h: resp %0d, the address is mapped", addr,
                                              resp));
        end
        if (rule_window(addr) && data != 0) begin
          wrong++;
          if (wrong <= 20) env.fail($sformatf("rule counter 0x%04h reads %08h after reset", addr,
                                              data));
        end
      end else begin
        unmapped++;
        if (resp != 2'b10 || data != 0) begin
          wrong++;
          if (wrong <= 20)
            env.fail($sformatf("read 0x%04h: %08h resp %0d, expected SLVERR and 0", addr, data,
                               resp));
        end
        env.axil.write(addr, 32'hFFFF_FFFF, resp);
        if (resp != 2'b10) begin
          wrong++;
          if (wrong <= 20) env.fail($sformatf("write 0x%04h: resp %0d, expected SLVERR", addr, resp));
        end
      end
      if (rule_window(addr) && a % 64 == 0) begin
        env.axil.write(addr, 32'h1, resp);
        if (resp != 2'b10) begin
          wrong++;
          if (wrong <= 20) env.fail($sformatf("rule counter write 0x%04h: resp %0d", addr, resp));
        end
      end
    end
    $display("REGISTERS: %0d mapped and %0d unmapped word addresses, %0d wrong", mapped,
             unmapped, wrong);
  endtask

  // Writes of read-only registers are answered OKAY and change nothing
  task check_read_only();
    bit [1:0]  resp;
    foreach (map[i]) begin
      if (!(map[i].access inside {STATS_RO, STATS_STATUS, STATS_ROWS})) continue;
      env.axil.write(map[i].addr, $urandom(), resp);
      if (resp != 0) env.fail($sformatf("write of read-only %s: resp %0d", map[i].name, resp));
    end
  endtask

  // The header's values, printed by a small program built from it
  task check_header();
    string     path;
    int        fd;
    int        lines = 0;
    int        wrong = 0;
    bit [31:0] doc[string];
    string     name;
    bit [31:0] value;
    doc["VFW_REG_ID"] = 16'h0000;
    doc["VFW_REG_CONFIG_RULES"] = 16'h0004;
    doc["VFW_REG_CONFIG_SLOTS"] = 16'h0008;
    doc["VFW_REG_CTRL"] = StatsCtrl;
    doc["VFW_REG_STATUS"] = StatsStatus;
    doc["VFW_REG_IRQ_STATUS"] = StatsIrqStatus;
    doc["VFW_REG_IRQ_ENABLE"] = StatsIrqEnable;
    doc["VFW_REG_BUF_RESERVE0"] = 16'h0020;
    doc["VFW_REG_BUF_RESERVE1"] = 16'h0024;
    doc["VFW_REG_BUF_FREE"] = StatsBufFree;
    doc["VFW_REG_TICK_DIVIDER"] = StatsTickDivider;
    doc["VFW_REG_OCCUPANCY"] = StatsOccupancy;
    doc["VFW_REG_ZONE_CFG(15)"] = 16'h013C;
    doc["VFW_REG_VLAN_MAP0(15)"] = 16'h023C;
    doc["VFW_REG_VLAN_MAP1(15)"] = 16'h027C;
    doc["VFW_REG_ZONE_DEFAULTS"] = 16'h0280;
    doc["VFW_REG_HASH_KEY(3)"] = 16'h030C;
    doc["VFW_REG_TIMEOUT(7)"] = 16'h035C;
    doc["VFW_REG_EVICT_IDLE"] = 16'h0360;
    doc["VFW_REG_RANDOM_THRESHOLD"] = 16'h0364;
    doc["VFW_REG_MISS_CAP"] = 16'h0368;
    doc["VFW_REG_TOKEN_RATE(15)"] = 16'h03BC;
    doc["VFW_REG_TOKEN_BURST(15)"] = 16'h03FC;
    doc["VFW_REG_EVENT_MASK"] = StatsEventMask;
    doc["VFW_REG_EVENT_DROPS"] = StatsEventDrops;
    doc["VFW_REG_COUNTER_LO(1,21)"] = 16'h12A8;
    doc["VFW_REG_COUNTER_HI(1,21)"] = 16'h12AC;
    doc["VFW_REG_LOADER_FIRST"] = 16'h0400;
    doc["VFW_REG_LOADER_LAST"] = 16'h04FF;
    doc["VFW_REG_RULE_CNT_FIRST"] = 16'h3FF0;
    doc["VFW_REG_RULE_CNT_LAST"] = 16'h7FFF;
    doc["VFW_REG_LOAD_CMD"] = StatsLoadCmd;
    doc["VFW_REG_LOAD_STATUS"] = StatsLoadStatus;
    doc["VFW_REG_RULE_MISC"] = 16'h0450;
    doc["VFW_REG_RULE_DPORT"] = 16'h045C;
    doc["VFW_REG_LOAD_FREE"] = StatsLoadFree;
    doc["VFW_REG_LOAD_ROWS"] = 16'h0464;
    doc["VFW_ID_VALUE"] = 32'h5646_5701;
    doc["VFW_TICK_DIVIDER_RESET"] = 57500;
    doc["VFW_HASH_KEY0_RESET"] = 32'h9E3779B9;
    doc["VFW_HASH_KEY3_RESET"] = 32'hC2B2AE35;
    doc["VFW_EVICT_IDLE_RESET"] = 10;
    doc["VFW_TOKEN_RATE_RESET"] = 32'hFFFF;
    doc["VFW_TOKEN_BURST_RESET"] = 32'hFFFF;
    doc["VFW_EVENT_MASK_RESET"] = 32'hE;
    doc["VFW_CTRL_OVERFLOW_MASK"] = 32'hC;
    doc["VFW_CTRL_FLUSH_MASK"] = 32'h100;
    doc["VFW_STATUS_TABLE_EMPTY_MASK"] = 32'h2;
    doc["VFW_IRQ_EVENT_DROP_MASK"] = 32'h2;
    doc["VFW_IRQ_ALL_MASK"] = 32'h7;
    doc["VFW_BUF_PAGES_MASK"] = 32'h3FF;
    doc["VFW_ZONE_CFG_MIRROR_MASK"] = 32'h40;
    doc["VFW_VLAN_MAP_ZONE_MASK"] = 32'h000F_0000;
    doc["VFW_VLAN_MAP_VALID_MASK"] = 32'h8000_0000;
    doc["VFW_MISS_CAP_MASK"] = 32'h3F;
    doc["VFW_EVENT_MASK_MASK"] = 32'hF;
    doc["VFW_RULE_SLOT_MASK"] = 32'h3FF;
    doc["VFW_LOAD_FREE_MASK"] = 32'h7FF;
    doc["VFW_LOAD_ROWS_DPORT_MASK"] = 32'h01FF_0000;
    doc["VFW_RULE_MISC_FLAGS_MASK"] = 32'h000F_0000;
    doc["VFW_DROP_REVALIDATED"] = 14;
    doc["VFW_DROP_ZONE_DEFAULT"] = 15;
    doc["VFW_CNT_HOST_CUT"] = 21;
    doc["VFW_CNT_MAPPED"] = 22;
    if (!$value$plusargs("REGS_H=%s", path)) begin
      env.fail("no +REGS_H file of the header's values");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      env.fail({"cannot open ", path});
      return;
    end
    while ($fscanf(fd, "%s %h\n", name, value) == 2) begin
      lines++;
      if (!doc.exists(name)) begin
        env.fail({"header value not known to the test: ", name});
        continue;
      end
      if (value != doc[name]) begin
        wrong++;
        env.fail($sformatf("header %s = 0x%0h, the register chapter gives 0x%0h", name, value,
                           doc[name]));
      end
      doc.delete(name);
    end
    $fclose(fd);
    foreach (doc[k]) env.fail({"header value missing from the listing: ", k});
    $display("REGISTERS: %0d header values compared with the register chapter, %0d differ", lines,
             wrong);
  endtask

  task control();
    bit [31:0] data, status;
    bit [1:0]  resp;
    bit        ok;
    build_map();

    // In the walk after reset a hash key write follows STATUS.table_empty.
    // The register table gives STATUS a reset value of 0, while the field
    // describes a table with no connection, so either reading is accepted.
    env.reset();
    loader.reset();
    stats.reset_cycle = env.sb.accept_from - 3;
    env.read(StatsStatus, status);
    env.axil.write(StatsHashKey, 32'h0bad_cafe, resp);
    env.read(StatsStatus, data);
    $display("REGISTERS: STATUS %08h and %08h around a hash key write in the walk, resp %0d",
             status, data, resp);
    if (!status[1] && !data[1] && resp != 2'b10)
      env.fail("HASH_KEY write taken while STATUS.table_empty was 0");
    if (status[1] && data[1] && resp != 2'b00)
      env.fail("HASH_KEY write refused while STATUS.table_empty was 1");
    if (status[0] || data[0]) env.fail("STATUS.table_ready set during the walk after reset");
    env.write(StatsHashKey, 32'h9E3779B9);

    env.cycles(BufferInitCycles);
    env.wait_table_ready(TableInitCycles, ok);
    if (!ok) env.fail("table not ready after reset");
    begin
      vfw_load_status_t idle;
      loader.poll(idle);
    end
    env.axil.max_delay = 0;
    check_header();
    check_reset_values("after reset");
    env.read(StatsStatus, status);
    if (status != 32'h3) env.fail($sformatf("STATUS %08h with the table ready and empty", status));
    env.read(16'h0464, data);
    $display("REGISTERS: LOAD_ROWS %08h after reset", data);
    if ((data & ~32'h01FF_01FF) != 0) env.fail($sformatf("LOAD_ROWS unused bits set: %08h", data));
    scan_map();
    check_reset_values("after the unmapped writes");
    check_read_only();
    check_reset_values("after the read-only writes");
    check_write_rules();
    check_reset_values("after the write rules");

    // LOAD_CMD without wstrb[0] has no effect, and reads 0
    env.axil.write(StatsLoadCmd, 32'h1, resp, 4'b1110);
    env.read(StatsLoadStatus, data);
    if (resp != 0 || data[1]) env.fail($sformatf("LOAD_CMD without wstrb[0] opened a build: %08h",
                                                 data));

    // CTRL.flush reads 0, needs wstrb[1], and drops table_ready for the walk
    env.axil.write(StatsCtrl, 32'h100, resp, 4'b1101);
    env.read(StatsStatus, status);
    if (!status[0]) env.fail("a flush without wstrb[1] took the table down");
    env.axil.write(StatsCtrl, 32'h100, resp);
    env.read(StatsCtrl, data);
    env.read(StatsStatus, status);
    if (data != 0) env.fail($sformatf("CTRL reads %08h after a flush write", data));
    if (status[0]) env.fail("STATUS.table_ready high right after a flush request");
    env.wait_table_ready(TableInitCycles, ok);
    if (!ok) env.fail("table not ready after the flush");

    // IRQ_STATUS: set by a cut host copy, kept by a write of 0 or without
    // wstrb[0], cleared by a write of 1
    env.axil.max_delay = 3;
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS, ACT_FORWARD, 1);
    env.sb.allow_host_cut = 1;
    env.host.stall_percent = 100;
    for (int i = 0; i < 8; i++) env.send(0, udp(1514, 0));
    while (!env.rx[0].idle()) env.cycles(1);
    env.cycles(500);
    env.host.stall_percent = 0;
    env.read(StatsIrqStatus, data);
    if (data != 32'h1) env.fail($sformatf("IRQ_STATUS %08h after a cut copy", data));
    env.axil.write(StatsIrqStatus, 32'h0, resp);
    env.axil.write(StatsIrqStatus, 32'hFFFF_FFFF, resp, 4'b1110);
    env.read(StatsIrqStatus, data);
    if (data != 32'h1) env.fail($sformatf("IRQ_STATUS %08h after writes that clear nothing", data));
    env.axil.write(StatsIrqStatus, 32'h1, resp, 4'b0001);
    env.read(StatsIrqStatus, data);
    if (data != 32'h0) env.fail($sformatf("IRQ_STATUS %08h after a write of 1", data));
    env.drain();
    env.check_counters();

    // HASH_KEY refused while a connection is held, with the key kept
    stats_start(ZONE_STATEFUL);
    begin
      vfw_rule rules[$];
      rules.push_back(allow_all());
      load_rules(rules, ok);
    end
    if (ok) begin
      send_spaced(new_udp(0, 4789));
      env.cycles(200);
      env.read(StatsStatus, status);
      env.axil.write(StatsHashKey + 16'd4, 32'h1234_5678, resp);
      env.read(StatsHashKey + 16'd4, data);
      if (status[1] || resp != 2'b10 || data != 32'h7F4A7C15)
        env.fail($sformatf("HASH_KEY[1] write with a connection: STATUS %08h resp %0d reads %08h",
                           status, resp, data));
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Reset in mid-traffic, access in the first cycle after it
  // ==========================================================================

  // Called right after env.reset returns, in the first cycle after reset:
  // a read and a write are presented at once. The readies stay low in that
  // cycle and both are taken in the second.
  task first_cycle_access(bit [15:0] read_addr, bit [15:0] write_addr, bit [31:0] write_data,
                          output bit [31:0] read_data, output bit [1:0] read_resp,
                          output bit [1:0] write_resp, output int read_cycles);
    virtual vfw_tb_axil_if bus = env.axil.vif;
    int waited;
    bus.arvalid <= 1;
    bus.araddr  <= read_addr;
    bus.awvalid <= 1;
    bus.awaddr  <= write_addr;
    bus.wvalid  <= 1;
    bus.wdata   <= write_data;
    bus.wstrb   <= 4'hF;
    bus.rready  <= 1;
    bus.bready  <= 1;
    @(posedge bus.clk);
    if (bus.arready || bus.awready || bus.wready)
      env.fail("a ready was high in the first cycle after reset");
    @(posedge bus.clk);
    if (!(bus.arready && bus.awready && bus.wready))
      env.fail($sformatf("access not taken in the second cycle after reset: ready %b%b%b",
                         bus.arready, bus.awready, bus.wready));
    begin
      bit read_taken = bus.arready;
      bit address_taken = bus.awready;
      bit data_taken = bus.wready;
      waited = 0;
      while (!(read_taken && address_taken && data_taken) && waited++ < 100) begin
        if (read_taken) bus.arvalid <= 0;
        if (address_taken) bus.awvalid <= 0;
        if (data_taken) bus.wvalid <= 0;
        @(posedge bus.clk);
        read_taken |= bus.arready;
        address_taken |= bus.awready;
        data_taken |= bus.wready;
      end
      if (!(read_taken && address_taken && data_taken))
        env.fail("access presented in the first cycle after reset never taken");
    end
    bus.arvalid <= 0;
    bus.awvalid <= 0;
    bus.wvalid  <= 0;
    read_cycles = 0;
    waited = 0;
    write_resp = 2'b11;
    read_resp = 2'b11;
    while (waited < 1000 && (read_resp == 2'b11 || write_resp == 2'b11)) begin
      @(posedge bus.clk);
      waited++;
      if (bus.rvalid && read_resp == 2'b11) begin
        read_data   = bus.rdata;
        read_resp   = bus.rresp;
        read_cycles = waited;
        bus.rready <= 0;
      end
      if (bus.bvalid && write_resp == 2'b11) begin
        write_resp = bus.bresp;
        bus.bready <= 0;
      end
    end
    bus.rready <= 0;
    bus.bready <= 0;
  endtask

  // Registers away from their reset values, and state in every unit
  task busy_state(bit [31:0] zone_word);
    env.write(StatsIrqEnable, 32'h7);
    env.write(StatsTickDivider, 32'd1000);
    env.write(16'h0020, 32'd80);
    env.write(16'h0364, 32'd100);
    env.write(16'h0368, 32'd30);
    env.write(StatsTokenBurst + 16'd8, 32'h1234);
    env.write(StatsTimeout, 32'd77);
    env.write(StatsEventMask, 32'hA);
    stats.event_mask = 4'hA;
    for (int z = 2; z < Zones; z++) env.write(16'h0100 + 16'(4 * z), zone_word);
    env.write(16'h0240, 32'h8003_0064);
  endtask

  task reset_stats();
    bit        ok;
    int        rounds = plusarg_int("ROUNDS", 4);
    bit [15:0] first_reads[4] = '{16'h0000, 16'h1080, 16'h4010, StatsLoadStatus};
    build_map();
    for (int round = 0; round < rounds; round++) begin
      bit [31:0] data;
      bit [1:0]  read_resp, write_resp;
      int        read_cycles;
      vfw_rule   rules[$];
      int        slots[$];
      longint    value;

      // A ready table, connections, a rule set and a build left open
      hit_setup(ok);
      if (!ok) return;
      stats.reset_cycle = env.sb.accept_from - 3;
      for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_STATEFUL, ACT_DROP, round[0]);
      busy_state(32'h0000_0056);
      env.sb.allow_host_cut = 1;
      env.events.stall_percent = 80;
      env.host.stall_percent = 60;
      loader.begin_build(1, ok);
      loader.stage(udp_range_rule(7000, 7999, ACT_DROP));
      env.write(16'h0408, 32'd9);

      // Traffic at line rate: hits, new flows and denied ones, until reset
      for (int i = 0; i < 3000; i++)
        for (int p = 0; p < Ports; p++) begin
          vfw_frame f;
          if (i % 8 == 7) f = new_udp(p, 4789 + i % 3, $urandom_range(60, 300));
          else f = hit_frame(p, gen.random_length(80));
          env.send(p, f);
        end
      env.cycles(2000 + 700 * round);
      if (round == 3) begin
        // The loader mid-command: an ADD running when reset comes
        env.write(StatsLoadCmd, 32'h3);
        env.cycles(40);
      end
      for (int p = 0; p < Ports; p++)
        if (env.rx[p].idle()) env.fail("traffic ended before the reset");

      // Reset, then the access in the first cycle after it
      env.axil.read_lock.get();
      env.axil.write_lock.get();
      env.reset(2 + 5 * round);
      loader.reset();
      first_cycle_access(first_reads[round], 16'h013C, 32'h0000_0012, data, read_resp,
                         write_resp, read_cycles);
      env.axil.read_lock.put();
      env.axil.write_lock.put();
      $display("RESET: round %0d, read of 0x%04h in the first cycle answered %08h resp %0d after %0d cycles, write resp %0d",
               round, first_reads[round], data, read_resp, read_cycles, write_resp);
      if (read_resp != 0 || write_resp != 0)
        env.fail($sformatf("first-cycle access: read resp %0d, write resp %0d", read_resp,
                           write_resp));
      case (first_reads[round])
        16'h0000: if (data != 32'h5646_5701 || read_cycles != 2)
          env.fail($sformatf("ID read in the first cycle: %08h after %0d cycles", data,
                             read_cycles));
        StatsLoadStatus: if (data[31:1] != 0)
          env.fail($sformatf("LOAD_STATUS %08h right after reset", data));
        16'h1080: if (data > env.sb.received[0] || read_cycles > 72)
          env.fail($sformatf("rx_frames read in the clearing pass: %0d after %0d cycles (at most 72), %0d frames begun since reset",
                             data, read_cycles, env.sb.received[0]));
        default: if (data != 0 || read_cycles > VfwCfgDefault.rules / 4 + 8)
          env.fail($sformatf("rule counter read in its clearing pass: %08h after %0d cycles, at most %0d",
                             data, read_cycles, VfwCfgDefault.rules / 4 + 8));
      endcase
      env.model.zone_cfg[15] = '{mode: ZONE_STATEFUL, non_ip_action: ACT_FORWARD,
                                 no_match_action: ACT_DROP, mirror: 1'b0};

      // Everything back at reset, the write of the first cycle kept
      env.events.stall_percent = 0;
      env.host.stall_percent = 0;
      env.cycles(BufferInitCycles);
      begin
        vfw_load_status_t idle;
        loader.poll(idle);
      end
      env.read(16'h013C, data);
      if (data != 32'h12) env.fail($sformatf("ZONE_CFG[15] reads %08h after the first-cycle write",
                                             data));
      env.write(16'h013C, 32'h10);
      env.model.zone_cfg[15] = '{mode: ZONE_BYPASS, non_ip_action: ACT_FORWARD,
                                 no_match_action: ACT_DROP, mirror: 1'b0};
      check_reset_values($sformatf("round %0d after reset", round), 1);
      for (int i = 0; i < StatsPairs; i += (i < 16 ? 1 : 61)) begin
        read_rule(i, 0, value);
        if (value != 0) env.fail($sformatf("rule pair %0d holds %0d packets after reset", i, value));
      end
      read_rule(StatsRetired, 1, value);
      if (value != 0) env.fail($sformatf("retired pair holds %0d bytes after reset", value));
      env.drain();
      env.check_counters();
      check_rule_counters($sformatf("after reset %0d", round));
      check_events($sformatf("after reset %0d", round));
      events_checked();
    end
  endtask

  // ==========================================================================
  // Every drop reason driven and counted
  // ==========================================================================

  string reason_names[16] = '{"none", "window_full", "no_buffer", "rx_error", "malformed",
                              "too_deep", "non_ip", "acl_deny", "tcp_no_conn", "tcp_invalid",
                              "table_full", "classifier_busy", "not_ready", "admission",
                              "revalidated", "zone_default"};

  // The counters of one phase against the scoreboard, and the reasons the
  // phase drives counted at least once on some port
  task reasons_counted(string phase, int wanted[$]);
    longint counts[Ports][16];
    env.check_counters();
    for (int p = 0; p < Ports; p++)
      for (int b = 1; b < 16; b++) env.read_counter(p, b, counts[p][b]);
    foreach (wanted[i]) begin
      int b = wanted[i];
      int sure = env.sb.definite[0][b] + env.sb.definite[1][b];
      int open = env.sb.flexible_in[0][b] + env.sb.flexible_in[1][b];
      $display("DROP_REASONS: %s %s counted %0d and %0d, model %0d sure and %0d open", reason_names[b],
               phase, counts[0][b], counts[1][b], sure, open);
      if (counts[0][b] + counts[1][b] == 0)
        env.fail($sformatf("%s: no frame counted as %s", phase, reason_names[b]));
    end
    if (counts[0][15] != 0 || counts[1][15] != 0) env.fail("zone_default counted");
  endtask

  task drop_reasons();
    bit      ok;
    vfw_rule rules[$];

    // Window and pages: both TX ports stopped, small frames on port 0 and
    // jumbo frames on port 1
    start_clean();
    env.sb.port_window_full[0] = 1;
    env.sb.port_no_buffer[1]   = 1;
    env.tx[0].add_pause(env.cif.cycle + 10, 6000);
    env.tx[1].add_pause(env.cif.cycle + 10, 6000);
    env.cycles(20);
    for (int i = 0; i < 120; i++) env.send(0, udp(60, 0));
    for (int i = 0; i < 50; i++) env.send(1, udp(1514, 1));
    env.drain();
    reasons_counted("buffer", '{DROP_WINDOW_FULL, DROP_NO_BUFFER});

    // Decision reasons: a stateful zone that is still walking, then every
    // parse and lookup outcome one frame after another
    env.reset();
    loader.reset();
    env.cycles(300);
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_STATEFUL, ACT_DROP);
    for (int i = 0; i < 40; i++) begin
      vfw_frame f = udp(60, i % 2);
      f.min_period = 8;
      env.send(i % 2, f);
    end
    env.drain();
    settle_table();
    env.write(StatsTokenRate + 16'd8, 32'd0);
    stats.refuse_zone[2] = 1;
    env.set_zone(4, ZONE_BYPASS);
    for (int p = 0; p < Ports; p++) begin
      env.set_vlan(p, 0, 1, 12'd200, 4'd2);
      env.set_vlan(p, 1, 1, 12'd400, 4'd4);
    end
    rules.push_back(udp_range_rule(7000, 7999, ACT_DROP));
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    handshake(1000, 5000);
    for (int i = 0; i < 8; i++) begin
      int       p = i % 2;
      vfw_frame f;
      send_spaced(gen.malformed(0, 0, i).build(p), 20);
      send_spaced(gen.too_deep(300).build(p), 20);
      send_spaced(gen.non_ip(80).build(p), 20);
      f = gen.base(100, 1, 12'd400).build(p);
      f.error = 1;
      send_spaced(f, 20);
      send_spaced(new_udp(p, 7000 + i), 20);
      send_spaced(tcp(p, 32'h0a63_0001 + i, 32'h0a63_0101, 16'(3000 + i), 16'd80, 8'h10, 1, 1), 20);
      send_spaced(a_to_b(8'h00, 1001, 5001), 20);
      send_spaced(new_udp(p, 4789, 60, 0, 12'd200), 20);
    end
    env.drain();
    reasons_counted("decide", '{DROP_RX_ERROR, DROP_MALFORMED, DROP_TOO_DEEP, DROP_NON_IP,
                                DROP_ACL_DENY, DROP_TCP_NO_CONN, DROP_TCP_INVALID, DROP_NOT_READY,
                                DROP_ADMISSION});

    // A SYN flood on both ports past the ACL rate and past the table's size
    stats_start(ZONE_STATEFUL);
    rules.delete();
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    env.model.busy_possible = 1;
    env.sb.port_window_full = '{1, 1};
    for (int i = 0; i < plusarg_int("FLOODS", 40000); i++) begin
      vfw_frame f = tcp(i % 2, $urandom(), $urandom(), 16'($urandom()), 80, 8'h02, $urandom(), 0);
      env.send(i % 2, f);
    end
    env.drain();
    reasons_counted("flood", '{DROP_TABLE_FULL, DROP_CLASSIFIER_BUSY});
  endtask

  // ==========================================================================
  // Frames of connections that a revalidating commit denies
  // ==========================================================================

  // The new set denies every UDP flow. Each frame of a doomed flow is
  // decided by its connection, dropped as revalidated, or dropped as a miss
  // of the new set, and the model leaves all three open from the commit to
  // the flow's delete record (interface sections 7.7 and 8.2). Every doomed
  // flow sends on both ports from before the build until LOAD_STATUS shows
  // the walk ended. A connection's frames are dropped as revalidated only
  // in the few cycles between its scheduled delete and the delete, so the
  // commit is repeated over several rounds, each of which opens the UDP
  // flows again under a set that allows them. The order is checked in each
  // round: once a frame of a flow was dropped, no later frame of it may
  // leave.
  task drop_revalidated();
    bit       ok;
    vfw_rule  deny_udp[$];
    vfw_rule  allow[$];
    longint   counted[Ports];
    deny_udp.push_back(udp_range_rule(0, 65535, ACT_DROP));
    deny_udp.push_back(allow_all());
    allow.push_back(allow_all());
    hit_setup(ok);
    if (!ok) return;
    env.set_ctrl(0, 1);
    // Deny records off, so that the event buffer keeps every delete record
    set_event_mask(4'h6);
    doomed_flows.delete();
    kept_flows.delete();
    foreach (flows[i])
      if (flows[i].tcp) kept_flows.push_back(flows[i]);
      else doomed_flows.push_back(flows[i]);
    for (int p = 0; p < Ports; p++) env.read_counter(p, DROP_REVALIDATED, counted[p]);

    for (int round = 0; round < StatsRevalidateRounds; round++) begin
      string     doomed[$];
      vfw_frame  probes[$];
      longint    from;
      longint    now[Ports];
      bit [31:0] drops_before, drops_after;
      // Cleared by statements, since Verilator keeps a block's variables
      // from one pass of the loop to the next
      doomed.delete();
      probes.delete();

      // Later rounds open the UDP flows again under a set that allows them
      if (round > 0) begin
        load_rules(allow, ok);
        if (!ok) return;
        open_flows(doomed_flows);
        env.model.settle(env.cif.cycle);
        foreach (doomed_flows[i])
          if (!established(doomed_flows[i]))
            env.fail($sformatf("round %0d: UDP flow %0d not open again in the model", round, i));
      end
      foreach (env.model.conns[key])
        if (env.model.conns[key].orig_desc.protocol == ProtoUdp) doomed.push_back(key);

      env.read(StatsEventDrops, drops_before);
      from = env.cif.cycle;
      walk_streaming = 1;
      fork
        doomed_stream(0);
        doomed_stream(1);
        begin
          env.cycles(500);
          load_rules(deny_udp, ok);
          walk_streaming = 0;
        end
      join
      env.drain();
      if (!ok) return;

      // After the walk every doomed frame is a miss that the new set denies
      foreach (doomed_flows[i])
        for (int side = 0; side < 2; side++) begin
          vfw_frame f = doomed_flows[i].data(side, doomed_flows[i].min_length());
          send_spaced(f, 40);
          probes.push_back(f);
        end
      env.drain();
      foreach (probes[i]) begin
        vfw_sb_item e = stats.item_of(env.sb, probes[i]);
        if (e == null || e.alts.size() != 0 || e.decision.reason != DROP_ACL_DENY ||
            e.decision.source != SRC_RULE || e.tx_seen)
          env.fail($sformatf("doomed flow after the walk: %s not dropped as acl_deny by the new set",
                             probes[i].describe()));
      end

      env.read(StatsEventDrops, drops_after);
      for (int p = 0; p < Ports; p++) env.read_counter(p, DROP_REVALIDATED, now[p]);
      $display("REVALIDATED: round %0d, %0d and %0d frames counted as revalidated", round,
               now[0] - counted[0], now[1] - counted[1]);
      counted = now;
      check_doomed_order(doomed, from, env.cif.cycle, drops_after - drops_before);
    end
    print_outcomes("REVALIDATED");
    reasons_counted("walk", '{DROP_REVALIDATED});
  endtask

  // One port's traffic at line rate until walk_streaming is cleared: each
  // doomed flow in turn, and every eighth frame a hit of a random kept flow.
  // The two ports start half the list apart.
  task doomed_stream(int port);
    int next = port * doomed_flows.size() / 2;
    int count = 0;
    while (walk_streaming) begin
      vfw_flow fl;
      if (env.rx[port].queue.size() >= 2) begin
        env.cycles(1);
        continue;
      end
      if (++count % 8 == 0) fl = kept_flows[$urandom_range(0, kept_flows.size() - 1)];
      else begin
        fl = doomed_flows[next % doomed_flows.size()];
        next++;
      end
      env.send(port, fl.data(fl.orig_port == port ? 0 : 1, fl.min_length()));
    end
  endtask

  // Frames of one key on the two ports may reach the lookup in either order
  // when their first beats lie this close
  localparam int PortsOrderSlack = 24;

  // Frames whose first beat lies from one cycle to another, and the delete
  // records of those cycles, of the keys one revalidating commit dooms
  function void check_doomed_order(string keys[$], longint from, longint to, bit [31:0] drops);
    int records = 0;
    int left_total = 0;
    int dropped_total = 0;
    foreach (keys[k]) begin
      vfw_sb_item first_drop[Ports];
      int         count = 0;
      // Cleared for each key by a statement, because Verilator keeps a block
      // variable that has no initial value from one pass of the loop to the
      // next
      for (int p = 0; p < Ports; p++) first_drop[p] = null;
      for (int p = 0; p < Ports; p++)
        foreach (env.sb.items[p][i]) begin
          vfw_sb_item e = env.sb.items[p][i];
          bit         upper;
          if (e.frame.first_cycle < from || e.frame.first_cycle > to) continue;
          if (env.model.key_of(e.desc, upper) != keys[k]) continue;
          if (!(e.tx_seen || e.host_seen)) begin
            if (first_drop[p] == null) first_drop[p] = e;
            dropped_total++;
          end else left_total++;
        end
      for (int p = 0; p < Ports; p++)
        foreach (env.sb.items[p][i]) begin
          vfw_sb_item e = env.sb.items[p][i];
          bit         upper;
          if (e.frame.first_cycle < from || e.frame.first_cycle > to) continue;
          if (!(e.tx_seen || e.host_seen) || env.model.key_of(e.desc, upper) != keys[k]) continue;
          if (first_drop[p] != null && e.seq > first_drop[p].seq)
            env.fail($sformatf("%s left after the drop of %s, same port", e.frame.describe(),
                               first_drop[p].frame.describe()));
          if (first_drop[1 - p] != null &&
              e.frame.first_cycle > first_drop[1 - p].frame.first_cycle + PortsOrderSlack)
            env.fail($sformatf("%s left after the drop of %s, other port", e.frame.describe(),
                               first_drop[1 - p].frame.describe()));
        end
      foreach (env.sb.event_log[i]) begin
        bit [63:0] word[6];
        if (env.sb.event_frames[i].first_cycle < from || env.sb.event_frames[i].first_cycle > to)
          continue;
        for (int w = 0; w < 6; w++) word[w] = env.sb.event_word(env.sb.event_frames[i], w);
        if (word[0][3:0] == StatsEventDelete && word[0][7:4] == StatsDeleteRevalidate &&
            env.model.record_key(word) == keys[k])
          count++;
      end
      records += count;
      if (count > 1) env.fail($sformatf("%0d revalidate delete records of %s", count, keys[k]));
    end
    $display("REVALIDATED: %0d doomed flows, %0d of their frames left and %0d dropped, %0d revalidate delete records, %0d records dropped",
             keys.size(), left_total, dropped_total, records, drops);
    if (keys.size() == 0) env.fail("the commit doomed no flow");
    if (records + int'(drops) < keys.size())
      env.fail($sformatf("%0d revalidate delete records and %0d dropped for %0d doomed flows",
                         records, drops, keys.size()));
  endfunction
endclass
