// ============================================================================
// vfw_tb_tests.svh : top-level tests
// ============================================================================

// Zone plan of one random phase
class vfw_random_config;
  rand vfw_zone_mode_e mode[Zones];
  rand vfw_action_e    non_ip[Zones];
  rand bit             mirror[Zones];
  rand bit             valid[Ports][VlanMapEntries];
  rand bit [11:0]      vid[Ports][VlanMapEntries];
  rand bit [3:0]       vlan_zone[Ports][VlanMapEntries];
  rand bit [3:0]       untagged[Ports];
  rand bit [3:0]       default_zone[Ports];
  rand bit             fail_open;

  constraint c_codes {
    foreach (mode[z]) mode[z] inside {ZONE_BYPASS, ZONE_STATELESS, ZONE_STATEFUL};
    foreach (non_ip[z]) non_ip[z] inside {ACT_FORWARD, ACT_DROP, ACT_PUNT};
  }
  constraint c_mirror {
    foreach (mirror[z]) mirror[z] dist {1'b1 := 1, 1'b0 := 3};
  }
  // VIDs from the range the traffic uses, so that entries match and shadow
  constraint c_vlan {
    foreach (vid[p, i]) vid[p][i] inside {[1:14]};
    foreach (valid[p, i]) valid[p][i] dist {1'b1 := 3, 1'b0 := 1};
  }
endclass

class vfw_tests;
  vfw_env     env;
  vfw_traffic gen;
  vfw_loader  loader;

  // Free-list build after reset, with margin
  localparam int BufferInitCycles = 600;
  // Table walk and the loader's tables after reset, with margin
  localparam int TableInitCycles  = 30000;

  function new(vfw_env env);
    this.env = env;
    gen      = new();
    loader   = new(env);
    loader.tag_window = plusarg_int("TAG_WINDOW", loader.tag_window);
  endfunction

  virtual task run(string name);
    env.test_name = name;
    case (name)
      "line_rate":         line_rate();
      "tx_pause":          tx_pause();
      "classify":          classify();
      "vlan_zone":         vlan_zone();
      "parse_cases":       parse_cases();
      "rx_error":          rx_error();
      "error_storm":       error_storm();
      "host_backpressure": host_backpressure();
      "buffer_pressure":   buffer_pressure();
      "buffer_reserve":    buffer_reserve();
      "buffer_pages":      buffer_pages();
      "overload":          overload();
      "reset_traffic":     reset_traffic();
      "reset_mid_frame":   reset_mid_frame();
      "reset_boundary":    reset_boundary();
      "first_cycle":       first_cycle();
      "registers":         registers();
      "reset_access":      reset_access();
      "smoke":             smoke();
      "random":            random_mix();
      "syn_ack_early":     syn_ack_early();
      "fcs_segment":       fcs_segment();
      "commit_in_flight":  commit_in_flight();
      "table_full":        table_full();
      "both_directions":   both_directions();
      "tcp_bidir":         tcp_bidir();
      "flush_traffic":     flush_traffic();
      "syn_flood":         syn_flood();
      "flow_cases":        flow_cases();
      default: $fatal(1, "unknown test %s", name);
    endcase
    env.finish();
  endtask

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task start_clean();
    env.reset();
    loader.reset();
    env.cycles(BufferInitCycles);
  endtask

  // Every zone in one mode, both ports untagged and default to zone 0
  task zones_all(vfw_zone_mode_e mode, vfw_action_e non_ip = ACT_FORWARD, bit mirror = 0);
    for (int z = 0; z < Zones; z++) env.set_zone(z, mode, non_ip, mirror);
    for (int p = 0; p < Ports; p++) env.set_zone_defaults(p, 4'd0, 4'd0);
  endtask

  // Tests whose IP frames meet stateless or stateful zones first let the
  // table walk after reset finish, so that every frame meets one table state.
  // The model follows the state STATUS shows.
  task settle_table();
    bit ready;
    env.wait_table_ready(TableInitCycles, ready);
    $display("TABLE: %s", ready ? "ready" : "not ready after the walk time");
  endtask

  task finish_traffic(int quiet = 400);
    env.drain(quiet);
    env.check_counters();
  endtask

  // Decisions of the test by source, action and reason, as the model made them
  function void print_outcomes(string tag);
    int outcome[string];
    foreach (env.sb.items[p]) foreach (env.sb.items[p][i]) begin
      vfw_sb_item e = env.sb.items[p][i];
      outcome[$sformatf("%s/%s/%s", e.decision.source.name(), e.decision.action.name(),
                        e.decision.reason.name())]++;
    end
    foreach (outcome[k]) $display("%s: %s %0d", tag, k, outcome[k]);
  endfunction

  function vfw_frame udp(int length, int port = 0);
    vfw_packet pkt = gen.base(length);
    pkt.protocol = ProtoUdp;
    return pkt.build(port);
  endfunction

  function int plusarg_int(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // ==========================================================================
  // Line rate on both ports, bypass zones
  // ==========================================================================

  task line_rate();
    int wire_len = plusarg_int("WIRE", 64);
    int length = plusarg_int("RANDOM_SIZES", 0) ? -1 : vfw_traffic::stream_len(wire_len);
    int frames = plusarg_int("FRAMES", 0);
    longint rx_cycles;
    longint latency = 0;
    env.test_name = (length < 0) ? "line_rate_mixed" : $sformatf("line_rate_%0d", wire_len);
    if (frames == 0) begin
      frames = int'(30000 * 1000 / vfw_wire_millicycles(length < 0 ? 1000 : length));
      if (frames < 24) frames = 24;
    end
    start_clean();
    zones_all(ZONE_BYPASS);
    if (plusarg_int("TX_UNPACED", 0) != 0) begin
      env.tx[0].line_pacing = 0;
      env.tx[1].line_pacing = 0;
    end
    env.cycles(20);
    for (int i = 0; i < frames; i++) begin
      vfw_frame f0 = udp(length < 0 ? gen.random_length(70) : length, 0);
      vfw_frame f1 = udp(length < 0 ? gen.random_length(70) : length, 1);
      f0.min_period = $urandom_range(0, plusarg_int("GAP", 0));
      f1.min_period = $urandom_range(0, plusarg_int("GAP", 0));
      env.send(0, f0);
      env.send(1, f1);
    end
    finish_traffic();

    // Zero loss, line rate offered, latency limit
    for (int p = 0; p < Ports; p++) begin
      if (env.sb.tx_frames[p] != frames)
        env.fail($sformatf("port %0d: %0d of %0d frames left", p, env.sb.tx_frames[p], frames));
      rx_cycles = env.rx[p].last_start_cycle - env.rx[p].first_cycle +
                  (vfw_wire_millicycles(length < 0 ? 60 : length) + 999) / 1000;
      if (env.sb.latency_max[p] > latency) latency = env.sb.latency_max[p];
      if (length > 0)
        $display("LINE_RATE: wire %0d bytes port %0d frames %0d in %0d RX cycles (%0.2f Gb/s) worst latency %0d cycles",
                 wire_len, p, frames, rx_cycles,
                 real'(frames) * real'(length + 24) * 8.0 * 0.575 / real'(rx_cycles),
                 env.sb.latency_max[p]);
    end
    env.sb.report_latency();
    if (latency > 64) env.fail($sformatf("worst latency %0d cycles, limit 64", latency));
  endtask

  // ==========================================================================
  // TX MAC pauses against an 86% load on one port
  // ==========================================================================

  task tx_pause();
    longint start;
    int     frames = 2200;
    start_clean();
    zones_all(ZONE_BYPASS);
    env.cycles(20);
    start = env.cif.cycle;
    for (int k = 0; k < 4; k++) env.tx[1].add_pause(start + 1000 + 2200 * k, 100);
    for (int i = 0; i < frames; i++) begin
      vfw_frame f = udp(60, 0);
      f.min_period = $urandom_range(4, 5);
      env.send(0, f);
    end
    finish_traffic();
    if (env.sb.tx_frames[0] != frames)
      env.fail($sformatf("%0d of %0d frames left", env.sb.tx_frames[0], frames));
    if (env.tx[1].pause_at.size() != 0) env.fail("not every pause was applied");
    env.sb.report_latency();
  endtask

  // ==========================================================================
  // Zones, non-IP actions, malformed, too deep, fragments, fail modes
  // ==========================================================================

  // Zone plan: port 0 untagged zone 1, VID 10 zone 2, VID 20 zone 3, VID 30
  // zone 4, a shadowed VID 10 entry, an invalid VID 40 entry, default zone 7.
  // Port 1 untagged zone 8, VID 10 zone 9, default zone 10.
  task zone_plan();
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS);
    env.set_zone(1, ZONE_STATEFUL, ACT_FORWARD, 0);
    env.set_zone(2, ZONE_STATELESS, ACT_DROP, 0);
    env.set_zone(3, ZONE_STATEFUL, ACT_PUNT, 0);
    env.set_zone(4, ZONE_BYPASS, ACT_DROP, 1);
    env.set_zone(5, ZONE_BYPASS, ACT_DROP, 0);
    env.set_zone(6, ZONE_STATEFUL, ACT_DROP, 0);
    env.set_zone(7, ZONE_STATEFUL, ACT_FORWARD, 1);
    env.set_zone(8, ZONE_STATELESS, ACT_PUNT, 1);
    env.set_zone(9, ZONE_BYPASS, ACT_PUNT, 0);
    env.set_zone(10, ZONE_STATEFUL, ACT_DROP, 0);
    for (int i = 0; i < VlanMapEntries; i++) begin
      env.set_vlan(0, i, 0, 12'd0, 4'd0);
      env.set_vlan(1, i, 0, 12'd0, 4'd0);
    end
    env.set_vlan(0, 0, 1, 12'd10, 4'd2);
    env.set_vlan(0, 1, 1, 12'd20, 4'd3);
    env.set_vlan(0, 2, 1, 12'd30, 4'd4);
    env.set_vlan(0, 3, 1, 12'd10, 4'd5);
    env.set_vlan(0, 4, 0, 12'd40, 4'd6);
    env.set_vlan(1, 5, 1, 12'd10, 4'd9);
    env.set_zone_defaults(0, 4'd1, 4'd7);
    env.set_zone_defaults(1, 4'd8, 4'd10);
  endtask

  function vfw_frame classify_frame(int port, int max_len);
    bit [11:0] vids[6] = '{12'd10, 12'd20, 12'd30, 12'd40, 12'd50, 12'd0};
    int        tags = $urandom_range(0, 2);
    bit [11:0] outer = vids[$urandom_range(0, 5)];
    int        length = $urandom_range(0, 3) == 0 ? $urandom_range(129, max_len) :
                                                    $urandom_range(60, 128);
    vfw_packet pkt = gen.mix(gen.random_kind(), length, tags, outer);
    vfw_frame  f = pkt.build(port);
    f.min_period = $urandom_range(2, 12) * f.beats();
    return f;
  endfunction

  task classify();
    int counts[4];
    start_clean();
    settle_table();
    zone_plan();
    for (int phase = 0; phase < 2; phase++) begin
      env.set_ctrl(phase == 1);
      env.cycles(10);
      for (int i = 0; i < 600; i++) begin
        env.send(0, classify_frame(0, 1514));
        env.send(1, classify_frame(1, 1514));
      end
      env.drain();
    end
    env.check_counters();
    for (int p = 0; p < Ports; p++) foreach (env.sb.items[p][i]) counts[env.sb.items[p][i].desc.status]++;
    $display("CLASSIFY: ok %0d non-ip %0d malformed %0d too-deep %0d, host copies %0d",
             counts[PARSE_OK], counts[PARSE_NON_IP], counts[PARSE_MALFORMED],
             counts[PARSE_TOO_DEEP], env.sb.host_frames);
    foreach (counts[s]) if (counts[s] == 0) env.fail($sformatf("no frame of parse status %0d", s));
  endtask

  // Each VLAN map rule in turn, one frame at a time, with punt and drop
  // actions telling the zones apart.
  task vlan_zone();
    start_clean();
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_STATEFUL, z[0] ? ACT_PUNT : ACT_DROP);
    env.set_ctrl(0);
    for (int i = 0; i < VlanMapEntries; i++) begin
      env.set_vlan(0, i, 1, 12'(100 + i), 4'(i));
      env.set_vlan(1, i, i[0], 12'(100 + i), 4'(15 - i));
    end
    env.set_vlan(0, 7, 1, 12'd101, 4'd4);
    env.set_vlan(1, 3, 1, 12'd4095, 4'd2);
    env.set_zone_defaults(0, 4'd13, 4'd6);
    env.set_zone_defaults(1, 4'd3, 4'd11);
    for (int i = 0; i < 400; i++) begin
      int        port = $urandom_range(0, 1);
      int        tags = $urandom_range(0, 2);
      bit [11:0] vid = $urandom_range(0, 3) == 0 ? 12'(4095 - $urandom_range(0, 3))
                                                  : 12'($urandom_range(98, 118));
      vfw_packet pkt;
      vfw_frame  f;
      if ($urandom_range(0, 4) == 0) pkt = gen.three_tags(64);
      else pkt = gen.non_ip($urandom_range(60, 200), tags, vid, 12'($urandom_range(0, 4095)));
      f = pkt.build(port);
      f.min_period = 12;
      env.send(port, f);
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // RX errors, short and long
  // ==========================================================================

  task rx_error();
    int long_left = 0, long_sent = 0;
    start_clean();
    env.sb.allow_host_cut = 1;
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS);
    env.set_zone(1, ZONE_BYPASS, ACT_FORWARD, 1);
    env.set_zone(2, ZONE_STATEFUL, ACT_PUNT, 0);
    env.set_vlan(0, 0, 1, 12'd1, 4'd1);
    env.set_vlan(1, 0, 1, 12'd1, 4'd1);
    env.set_vlan(0, 1, 1, 12'd2, 4'd2);
    env.set_vlan(1, 1, 1, 12'd2, 4'd2);
    env.set_zone_defaults(0, 4'd0, 4'd0);
    env.set_zone_defaults(1, 4'd0, 4'd0);
    for (int i = 0; i < 300; i++) begin
      for (int p = 0; p < Ports; p++) begin
        int        kind = $urandom_range(0, 2);
        int        length;
        int        pick = $urandom_range(0, 9);
        vfw_packet pkt;
        vfw_frame  f;
        if (pick < 5) length = $urandom_range(60, 128);
        else if (pick < 8) length = $urandom_range(129, 2000);
        else length = $urandom_range(4096, MaxFrameBytes);
        if (kind == 2) pkt = gen.non_ip(length, 1, 12'd2);
        else pkt = gen.ip(length, kind, 12'd1);
        f = pkt.build(p);
        f.error = $urandom_range(0, 1);
        f.min_period = f.beats() + $urandom_range(0, 8);
        env.send(p, f);
      end
    end
    finish_traffic();

    // A frame of 128 beats or more is released within 64 cycles of its first
    // beat, so its error cannot be known at release.
    for (int p = 0; p < Ports; p++) foreach (env.sb.items[p][i]) begin
      vfw_sb_item e = env.sb.items[p][i];
      if (e.frame.error && e.frame.length() >= 4096) begin
        long_sent++;
        if (e.tx_seen || e.host_seen) long_left++;
        else env.fail($sformatf("%s dropped, expected to leave with its error flag",
                                e.frame.describe()));
      end
    end
    $display("RX_ERROR: long errored frames %0d, left with error flag %0d", long_sent, long_left);
  endtask

  // ==========================================================================
  // Host backpressure: copies cut, TX never waits
  // ==========================================================================

  task host_backpressure();
    int cut = 0, complete = 0;
    start_clean();
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS, ACT_FORWARD, 1);
    env.set_zone(3, ZONE_STATEFUL, ACT_PUNT, 0);
    env.set_vlan(0, 0, 1, 12'd3, 4'd3);
    env.set_vlan(1, 0, 1, 12'd3, 4'd3);
    env.set_zone_defaults(0, 4'd0, 4'd0);
    env.set_zone_defaults(1, 4'd0, 4'd0);
    env.sb.allow_host_cut = 1;
    env.host.stall_percent = 90;
    for (int i = 0; i < 500; i++) begin
      for (int p = 0; p < Ports; p++) begin
        int        length = gen.random_length(80);
        vfw_packet pkt = ($urandom_range(0, 4) == 0) ? gen.non_ip(length, 1, 12'd3)
                                                     : gen.ip(length);
        env.send(p, pkt.build(p));
      end
    end
    env.drain();
    env.host.stall_percent = 0;
    env.check_counters();
    for (int p = 0; p < Ports; p++) foreach (env.sb.items[p][i]) begin
      if (env.sb.items[p][i].host_cut || env.sb.items[p][i].host_skipped) cut++;
      if (env.sb.items[p][i].host_seen && !env.sb.items[p][i].host_cut) complete++;
    end
    $display("HOST: copies complete %0d, cut or missing %0d", complete, cut);
    if (cut == 0) env.fail("no host copy was cut, so the test did not reach its case");
    if (complete == 0) env.fail("no host copy arrived whole");
    env.sb.report_latency();
    foreach (env.sb.latency_max[p])
      if (env.sb.latency_max[p] > 64)
        env.fail($sformatf("port %0d worst latency %0d with the host stalled", p,
                           env.sb.latency_max[p]));
  endtask

  // ==========================================================================
  // Reset in mid-traffic, access in the first cycle after reset
  // ==========================================================================

  task reset_traffic();
    start_clean();
    env.sb.allow_host_cut = 1;
    for (int round = 0; round < 3; round++) begin
      zones_all(ZONE_BYPASS, ACT_FORWARD, round == 1);
      env.cycles(10);
      for (int i = 0; i < 150; i++) begin
        env.send(0, gen.ip(gen.random_length(80)).build(0));
        env.send(1, gen.ip(gen.random_length(80)).build(1));
      end
      env.cycles($urandom_range(300, 3000));
      env.reset($urandom_range(1, 20), BufferInitCycles);
    end
    zones_all(ZONE_BYPASS);
    for (int i = 0; i < 200; i++) begin
      env.send(0, gen.ip(gen.random_length(80)).build(0));
      env.send(1, gen.ip(gen.random_length(80)).build(1));
    end
    finish_traffic();
    foreach (env.sb.received[p])
      if (env.sb.received[p] == 0) env.fail("no frame was checked after the last reset");
  endtask

  // Reset released in the middle of a jumbo frame on both ports: the rest of
  // that frame is ignored, and the frames after it are received (section 2.3).
  task reset_mid_frame();
    start_clean();
    env.sb.allow_host_cut = 1;
    for (int round = 0; round < 4; round++) begin
      zones_all(ZONE_BYPASS, ACT_FORWARD, round[0]);
      env.send(0, udp(MaxFrameBytes, 0));
      env.send(1, udp(MaxFrameBytes - 32 * round, 1));
      while (env.rx[0].idle() || env.rx[1].idle()) env.cycles(1);
      env.cycles(40 + 30 * round);
      env.reset(10 + 20 * round);
      if (env.rx[0].idle() || env.rx[1].idle())
        env.fail("the jumbo frames ended before reset was released");
      zones_all(ZONE_BYPASS, ACT_FORWARD, round[0]);
      for (int i = 0; i < 20; i++) begin
        env.send(0, gen.ip(gen.random_length(80)).build(0));
        env.send(1, gen.ip(gen.random_length(80)).build(1));
      end
      finish_traffic();
      foreach (env.sb.received[p])
        if (env.sb.received[p] != 20)
          env.fail($sformatf("port %0d: %0d frames checked after reset", p, env.sb.received[p]));
    end
  endtask

  // Frames placed around the end of reset: a 4-beat frame whose last beat
  // falls in cycle 1 - early + 3 of the release, then 60-byte frames back to
  // back. A frame under way when reset ends is ignored, and a frame whose first
  // beat comes in the first cycle after reset, or later, is received
  // (section 2.3).
  task reset_boundary();
    start_clean();
    env.rx[0].line_pacing = 0;
    env.rx[1].line_pacing = 0;
    for (int early = 1; early <= 8; early++) begin
      for (int p = 0; p < Ports; p++) begin
        env.send(p, udp(128, p));
        repeat (3) env.send(p, udp(60, p));
      end
      env.reset(10, 0, 1, early);
      env.drain();
      env.check_counters();
      $display("RESET_BOUNDARY: early %0d, frames received %0d and %0d", early,
               env.sb.received[0], env.sb.received[1]);
      foreach (env.sb.received[p])
        if (env.sb.received[p] != ((early <= 4) ? 3 : (early <= 6 ? 2 : (early <= 8 ? 1 : 0))))
          env.fail($sformatf("early %0d: %0d frames counted as received on port %0d", early,
                             env.sb.received[p], p));
    end
    env.rx[0].line_pacing = 1;
    env.rx[1].line_pacing = 1;
  endtask

  task first_cycle();
    bit [31:0] id;
    bit [1:0]  resp;
    bit        got_id;
    int        rounds = plusarg_int("ROUNDS", 4);
    start_clean();
    for (int round = 0; round < rounds; round++) begin
      vfw_frame f0 = udp(60 + 300 * round, 0);
      vfw_frame f1 = udp(60, 1);
      // Queue one frame per port so each starts in the first cycle after reset
      env.rx[0].line_pacing = 0;
      env.rx[1].line_pacing = 0;
      env.sb.allow_no_buffer = 1;
      env.rx[0].start_at = longint'(1) << 62;
      env.rx[1].start_at = longint'(1) << 62;
      env.send(0, f0);
      env.send(1, f1);
      env.reset(4 + round, 0, 1);
      fork
        env.axil.write(vfw_regs::zone_addr(5), vfw_regs::zone_word(
            '{mode: ZONE_STATEFUL, non_ip_action: ACT_PUNT, no_match_action: ACT_DROP,
              mirror: 1'b1}), resp);
        begin
          bit [1:0] read_resp;
          env.axil.read(RegId, id, read_resp);
          if (read_resp != 0 || id != VfwIdValue)
            env.fail($sformatf("ID read in the first cycle: %08h resp %0d", id, read_resp));
        end
      join
      if (resp != 0) env.fail("write in the first cycle after reset refused");
      env.model.zone_cfg[5] = '{mode: ZONE_STATEFUL, non_ip_action: ACT_PUNT,
                                no_match_action: ACT_DROP, mirror: 1'b1};
      begin
        bit [31:0] back;
        env.read(vfw_regs::zone_addr(5), back);
        if (back != vfw_regs::zone_word(env.model.zone_cfg[5]))
          env.fail($sformatf("zone 5 reads %08h after a write in the first cycle", back));
      end
      if (f0.first_cycle != env.sb.accept_from || f1.first_cycle != env.sb.accept_from)
        env.fail($sformatf("frames started at %0d/%0d, first cycle after reset is %0d",
                           f0.first_cycle, f1.first_cycle, env.sb.accept_from));
      env.cycles(BufferInitCycles);
      env.drain();
      env.check_counters();
    end
    env.rx[0].line_pacing = 1;
    env.rx[1].line_pacing = 1;
  endtask

  // ==========================================================================
  // Errored frames back to back at line rate, mirrored and punted, with the
  // error flag toggling on beats other than the last
  // ==========================================================================

  task error_storm();
    start_clean();
    env.sb.allow_host_cut = 1;
    env.rx[0].user_noise = 1;
    env.rx[1].user_noise = 1;
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS, ACT_FORWARD, z[0]);
    env.set_zone(2, ZONE_STATEFUL, ACT_PUNT, 0);
    for (int p = 0; p < Ports; p++) begin
      env.set_vlan(p, 0, 1, 12'd1, 4'd1);
      env.set_vlan(p, 1, 1, 12'd2, 4'd2);
      env.set_zone_defaults(p, 4'd0, 4'd3);
    end
    for (int i = 0; i < 1500; i++) begin
      for (int p = 0; p < Ports; p++) begin
        int        pick = $urandom_range(0, 9);
        int        length = pick < 6 ? $urandom_range(60, 160) : $urandom_range(161, 3000);
        vfw_packet pkt = (pick == 9) ? gen.non_ip(length, 1, 12'd2)
                                     : gen.ip(length, $urandom_range(0, 1), 12'd1);
        vfw_frame  f = pkt.build(p);
        f.error = $urandom_range(0, 1);
        env.send(p, f);
      end
    end
    finish_traffic();
    env.sb.report_latency();
  endtask

  // ==========================================================================
  // Hand-written frames at the parse-rule boundaries
  // ==========================================================================

  function void split(string line, ref string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == 8'd32 || c == 8'd9 || c == 8'd10 || c == 8'd13) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else word = {word, string'(c)};
    end
    if (word.len() > 0) tokens.push_back(word);
  endfunction

  // Each frame goes to port 0 in a stateful fail-closed zone whose non-IP
  // action is drop, so every parse status lands in its own counter.
  task parse_cases();
    string        path = "dv/tests/cases/top/parse_cases.txt";
    int           fd;
    string        line;
    string        tokens[$];
    int           cases = 0;
    vfw_tb_desc_t d;
    start_clean();
    settle_table();
    zones_all(ZONE_STATEFUL, ACT_DROP);
    env.set_ctrl(0);
    fd = $fopen(path, "r");
    if (fd == 0) begin
      env.fail({"cannot open ", path});
      return;
    end
    while ($fgets(line, fd)) begin
      vfw_frame          f = new();
      vfw_parse_status_e wanted;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      case (tokens[1])
        "OK":        wanted = PARSE_OK;
        "NON_IP":    wanted = PARSE_NON_IP;
        "MALFORMED": wanted = PARSE_MALFORMED;
        "TOO_DEEP":  wanted = PARSE_TOO_DEEP;
        default: begin
          env.fail($sformatf("unknown status [%s] of %0d tokens in %s", tokens[1], tokens.size(), line));
          continue;
        end
      endcase
      for (int t = 2; t < tokens.size(); t++) begin
        if (tokens[t].substr(0, 3) == "pad:") begin
          repeat (tokens[t].substr(4, tokens[t].len() - 1).atoi()) f.bytes.push_back(8'h00);
        end else begin
          for (int i = 0; i + 1 < tokens[t].len(); i += 2)
            f.bytes.push_back(8'(tokens[t].substr(i, i + 1).atohex()));
        end
      end
      f.port = 0;
      f.label = tokens[0];
      d = env.model.parse(f);
      if (d.status != wanted)
        env.fail($sformatf("case %s: the model parses %s, the case says %s", tokens[0],
                           d.status.name(), wanted.name()));
      f.min_period = 40;
      env.send(0, f);
      cases++;
    end
    $fclose(fd);
    if (cases < 20) env.fail($sformatf("only %0d cases read", cases));
    finish_traffic();
    $display("PARSE_CASES: %0d frames", cases);
  endtask

  // ==========================================================================
  // Buffer and window exhaustion on one port, the other untouched
  // ==========================================================================

  // TX1 stops for long stretches while RX0 runs at line rate, first with
  // 1,518-byte frames (the pages run out first) and then with 64-byte frames
  // (the window runs out first). Port 1 runs at line rate throughout and must
  // lose nothing, because its reserve and window are its own.
  task buffer_pressure();
    bit [31:0] free;
    int        lost[2];
    longint    no_buffer[2];
    longint    window_full[2];
    start_clean();
    zones_all(ZONE_BYPASS);
    env.cycles(20);
    for (int phase = 0; phase < 2; phase++) begin
      int length = phase == 0 ? 1514 : 60;
      int frames = phase == 0 ? 150 : 2000;
      env.sb.port_no_buffer[0]   = 1;
      env.sb.port_window_full[0] = 1;
      env.tx[1].add_pause(env.cif.cycle + 200, 3000);
      env.tx[1].add_pause(env.cif.cycle + 5000, 1500);
      for (int i = 0; i < frames; i++) begin
        env.send(0, udp(length, 0));
        env.send(1, udp(length, 1));
      end
      env.drain();
      env.read(RegBufFree, free);
      if (free != 512) env.fail($sformatf("BUF_FREE %0d after the buffer drained", free));
      env.read_counter(0, DROP_NO_BUFFER, no_buffer[phase]);
      env.read_counter(0, DROP_WINDOW_FULL, window_full[phase]);
      $display("BUFFER: %0d-byte frames, port 0 no_buffer %0d window_full %0d so far", length,
               no_buffer[phase], window_full[phase]);
    end
    if (no_buffer[0] == 0) env.fail("1,518-byte frames never ran out of pages");
    if (window_full[1] == window_full[0]) env.fail("64-byte frames never filled the window");
    env.check_counters();
    for (int p = 0; p < Ports; p++) begin
      lost[p] = 0;
      foreach (env.sb.items[p][i]) if (!env.sb.items[p][i].tx_seen) lost[p]++;
    end
    $display("BUFFER: port 0 lost %0d of %0d frames, port 1 lost %0d", lost[0],
             env.sb.received[0], lost[1]);
    if (lost[0] == 0) env.fail("port 0 lost nothing, so the buffer never ran out");
    if (lost[1] != 0) env.fail("port 1 lost frames while only port 0 was stopped");
  endtask

  // Frames held in the buffer by a stopped TX1, one at a time: each takes one
  // page per four beats, plus at most one for its start inside a page
  // (section 4.4), and every page comes back once TX1 runs. The page count
  // of a frame is taken from BUF_FREE before and after it.
  task buffer_pages();
    int        held_beats = 0;
    bit [31:0] free;
    bit [31:0] held_free;
    start_clean();
    zones_all(ZONE_BYPASS);
    env.tx[1].add_pause(env.cif.cycle + 5, 1000000);
    env.cycles(20);
    env.read(RegBufFree, held_free);
    if (held_free != 512) env.fail($sformatf("BUF_FREE %0d held_free any frame", held_free));
    for (int i = 0; i < 40; i++) begin
      int       length = $urandom_range(60, 600);
      vfw_frame f = udp(length, 0);
      int       least = f.beats() / 4 + (f.beats() % 4 != 0);
      env.send(0, f);
      while (!env.rx[0].idle()) env.cycles(1);
      env.cycles(40);
      env.read(RegBufFree, free);
      // The lane reads a few beats ahead of a stopped TX and frees the pages
      // it has read, so frames that start within the first 16 held beats
      // are not checked.
      if (held_beats >= 16 && (held_free - free < least || held_free - free > least + 1))
        env.fail($sformatf("frame of %0d beats took %0d pages, expected %0d or %0d", f.beats(),
                           held_free - free, least, least + 1));
      held_free = free;
      held_beats += f.beats();
    end
    $display("BUFFER: 40 frames held in %0d pages", 512 - free);
    env.tx[1].pause_left = 0;
    finish_traffic();
    env.read(RegBufFree, free);
    if (free != 512) env.fail($sformatf("BUF_FREE %0d after TX1 ran again", free));
  endtask

  // Reserves of 300 pages for port 0 and 64 for port 1 leave 148 shared.
  // With TX0 stopped, port 1 may hold at most 64 + 148 pages, and port 0,
  // whose TX runs, loses nothing (section 4.4).
  task buffer_reserve();
    bit [31:0] free;
    int        least = 512;
    int        lost[2];
    start_clean();
    zones_all(ZONE_BYPASS);
    env.write(RegBufReserve0, 32'd300);
    env.write(RegBufReserve1, 32'd64);
    env.sb.port_no_buffer[1]   = 1;
    env.sb.port_window_full[1] = 1;
    env.cycles(20);
    env.tx[0].add_pause(env.cif.cycle + 100, 4000);
    for (int i = 0; i < 120; i++) begin
      env.send(0, udp(1514, 0));
      env.send(1, udp(1514, 1));
    end
    repeat (60) begin
      env.cycles(50);
      env.read(RegBufFree, free);
      if (free < least) least = free;
    end
    finish_traffic();
    for (int p = 0; p < Ports; p++) begin
      lost[p] = 0;
      foreach (env.sb.items[p][i]) if (!env.sb.items[p][i].tx_seen) lost[p]++;
    end
    $display("BUFFER: reserves 300 and 64, fewest free pages %0d, lost port 0 %0d port 1 %0d",
             least, lost[0], lost[1]);
    if (lost[0] != 0) env.fail("port 0 lost frames with its own reserve and TX running");
    if (lost[1] == 0) env.fail("port 1 lost nothing, so its pages never ran out");
    if (least < 512 - 212 - 40)
      env.fail($sformatf("only %0d pages free: port 1 took more than its reserve and the shared pool",
                         least));
    if (least > 512 - 212 + 40)
      env.fail($sformatf("%0d pages free at least: port 1 never used the shared pool", least));
  endtask

  // Both ports at line rate into TX MACs that stall a third of the idle
  // cycles: pages and windows run out on both ports, and every frame must
  // still leave whole, leave truncated, or be counted once.
  task overload();
    int lost = 0;
    start_clean();
    settle_table();
    random_config();
    env.sb.allow_host_cut      = 1;
    env.sb.port_no_buffer      = '{1, 1};
    env.sb.port_window_full    = '{1, 1};
    env.host.stall_percent     = 50;
    env.events.stall_percent   = 50;
    env.tx[0].stall_percent    = 35;
    env.tx[1].stall_percent    = 35;
    for (int i = 0; i < 1500; i++) begin
      for (int p = 0; p < Ports; p++) begin
        vfw_packet pkt = gen.mix(gen.random_kind(), gen.random_length(60), $urandom_range(0, 2),
                                 12'($urandom_range(1, 14)));
        vfw_frame  f = pkt.build(p);
        f.error = ($urandom_range(0, 9) == 0);
        env.send(p, f);
      end
    end
    while (!(env.rx[0].idle() && env.rx[1].idle())) env.cycles(1);
    env.tx[0].stall_percent = 0;
    env.tx[1].stall_percent = 0;
    env.host.stall_percent  = 0;
    finish_traffic();
    for (int p = 0; p < Ports; p++)
      foreach (env.sb.items[p][i])
        if (!env.sb.items[p][i].tx_seen && !env.sb.items[p][i].host_seen &&
            env.sb.items[p][i].decision.action != ACT_DROP) lost++;
    $display("OVERLOAD: %0d frames offered, %0d forwarded or punted frames lost",
             env.sb.received[0] + env.sb.received[1], lost);
    if (lost == 0) env.fail("nothing was lost, so the overload never happened");
  endtask

  // ==========================================================================
  // Register map at the top: reset values, fields, responses, interrupt
  // ==========================================================================

  task expect_read(bit [15:0] addr, bit [31:0] value, bit [1:0] resp = 2'b00);
    bit [31:0] data;
    bit [1:0]  got;
    env.axil.read(addr, data, got);
    if (data != value || got != resp)
      env.fail($sformatf("read 0x%04h: %08h resp %0d, expected %08h resp %0d", addr, data, got,
                         value, resp));
  endtask

  task expect_write(bit [15:0] addr, bit [31:0] value, bit [1:0] resp = 2'b00,
                    bit [3:0] strb = 4'hf);
    bit [1:0] got;
    env.axil.write(addr, value, got, strb);
    if (got != resp)
      env.fail($sformatf("write 0x%04h: resp %0d, expected %0d", addr, got, resp));
  endtask

  // STATUS after the walk: table_empty set, table_ready by the time the
  // loader's tables may take
  task expect_status();
    bit [31:0] data;
    bit [1:0]  resp;
    bit        ready_ok;
    env.axil.read(RegStatus, data, resp);
    ready_ok = data[StatusTableReady] ? env.model.ready_for(env.cif.cycle)
                                      : !env.model.ready_surely(env.cif.cycle);
    if (resp != 0 || data[31:2] != 0 || data[StatusTableEmpty] != VfwTbLookupBuilt || !ready_ok)
      env.fail($sformatf("STATUS %08h resp %0d at cycle %0d after the walk", data, resp,
                         env.cif.cycle));
  endtask

  task registers();
    bit [31:0] word;
    bit [15:0] unmapped[6] = '{16'h000C, 16'h0034, 16'h0300, 16'h10B0, 16'h2000, 16'hFFFC};
    int        cut_seen;
    if (VfwTbLookupRegisters)
      unmapped = '{16'h000C, 16'h0038, 16'h0310, 16'h036C, 16'h2000, 16'hFFFC};
    start_clean();

    // Reset values
    expect_read(RegId, VfwIdValue);
    expect_read(RegId | 16'h3, VfwIdValue);
    $display("REGISTERS: built for %0d rules and %0d slots", VfwCfgDefault.rules,
             VfwCfgDefault.buckets * 4);
    expect_read(RegConfigRules, VfwCfgDefault.rules);
    expect_read(RegConfigSlots, VfwCfgDefault.buckets * 4);
    expect_read(RegCtrl, 32'h0);
    expect_status();
    expect_read(RegIrqStatus, 32'h0);
    expect_read(RegIrqEnable, 32'h0);
    expect_read(RegBufReserve0, VfwCfgDefault.reserve_pages);
    expect_read(RegBufReserve1, VfwCfgDefault.reserve_pages);
    expect_read(RegBufFree, VfwCfgDefault.pages);
    expect_read(RegTickDivider, 32'd57500);
    for (int z = 0; z < Zones; z++) expect_read(vfw_regs::zone_addr(z), 32'h10);
    for (int i = 0; i < VlanMapEntries; i++) begin
      expect_read(vfw_regs::vlan_addr(0, i), 32'h0);
      expect_read(vfw_regs::vlan_addr(1, i), 32'h0);
    end
    expect_read(RegZoneDefaults, 32'h0);
    for (int k = 0; k < 22; k++) begin
      expect_read(vfw_regs::counter_addr(0, k), 32'h0);
      expect_read(vfw_regs::counter_addr(1, k) + 16'd4, 32'h0);
    end

    // Read-write fields, unused bits read 0
    for (int i = 0; i < 20; i++) begin
      bit [31:0] value = $urandom();
      int        z = $urandom_range(0, 15);
      value[1:0] = $urandom_range(0, 2);
      value[3:2] = $urandom_range(0, 2);
      value[5:4] = $urandom_range(0, 2);
      expect_write(vfw_regs::zone_addr(z), value);
      expect_read(vfw_regs::zone_addr(z), value & 32'h7f);
      expect_write(vfw_regs::vlan_addr(i % 2, z), value);
      expect_read(vfw_regs::vlan_addr(i % 2, z), value & 32'h800f_0fff);
      expect_write(RegZoneDefaults, value);
      expect_read(RegZoneDefaults, value & 32'hffff);
      expect_write(RegBufReserve0 + 16'(4 * (i % 2)), 32'(i));
      expect_read(RegBufReserve0 + 16'(4 * (i % 2)), 32'(i));
    end
    expect_write(RegCtrl, 32'h0000_010B);
    expect_read(RegCtrl, 32'h0000_000B);
    expect_write(RegCtrl, 32'h0000_0000);
    expect_write(RegTickDivider, 32'h1234_0100);
    expect_read(RegTickDivider, 32'h0000_0100);

    // Reserved code 3 keeps the field while the others are written
    expect_write(vfw_regs::zone_addr(3), 32'h0000_0026);
    expect_write(vfw_regs::zone_addr(3), 32'h0000_0053);
    expect_read(vfw_regs::zone_addr(3), 32'h0000_0052);
    expect_write(RegCtrl, 32'h0000_0005);
    expect_write(RegCtrl, 32'h0000_000C);
    expect_read(RegCtrl, 32'h0000_0004);
    expect_write(RegCtrl, 32'h0000_0000);

    // Byte strobes
    expect_write(vfw_regs::vlan_addr(1, 7), 32'h8005_0123);
    expect_write(vfw_regs::vlan_addr(1, 7), 32'h0000_0f45, 2'b00, 4'b0001);
    expect_read(vfw_regs::vlan_addr(1, 7), 32'h8005_0145);
    expect_write(vfw_regs::vlan_addr(1, 7), 32'h0003_0000, 2'b00, 4'b0100);
    expect_read(vfw_regs::vlan_addr(1, 7), 32'h8003_0145);

    // A read and a write of one register at once: old or new value
    for (int i = 0; i < 16; i++) begin
      bit [31:0] old_value = 32'(i % 3);
      bit [31:0] new_value = 32'((i + 1) % 3);
      bit [31:0] seen;
      bit [1:0]  read_resp;
      bit [1:0]  write_resp;
      expect_write(vfw_regs::zone_addr(i), old_value);
      fork
        env.axil.write(vfw_regs::zone_addr(i), new_value, write_resp);
        env.axil.read(vfw_regs::zone_addr(i), seen, read_resp);
      join
      if (write_resp != 0 || read_resp != 0 || (seen != old_value && seen != new_value))
        env.fail($sformatf("zone %0d read %08h during a write of %08h over %08h", i, seen,
                           new_value, old_value));
      expect_read(vfw_regs::zone_addr(i), new_value);
    end

    // Read-only and unmapped addresses
    expect_write(RegId, 32'h0);
    expect_read(RegId, VfwIdValue);
    expect_write(RegStatus, 32'h1);
    expect_status();
    if (VfwTbLookupRegisters) lookup_registers();
    foreach (unmapped[i]) begin
      expect_read(unmapped[i], 32'h0, 2'b10);
      expect_write(unmapped[i], 32'hffff_ffff, 2'b10);
    end

    // Interrupt: a host copy cut with the host stalled
    env.reset();
    env.cycles(BufferInitCycles);
    expect_write(RegIrqEnable, 32'h1);
    for (int z = 0; z < Zones; z++) env.set_zone(z, ZONE_BYPASS, ACT_FORWARD, 1);
    env.sb.allow_host_cut = 1;
    env.host.stall_percent = 100;
    if (env.cif.irq !== 1'b0) env.fail("irq high before any cause");
    for (int i = 0; i < 8; i++) env.send(0, udp(1514, 0));
    while (!env.rx[0].idle()) env.cycles(1);
    env.cycles(500);
    env.read(RegIrqStatus, word);
    if (!word[IrqHostCut]) env.fail("IRQ_STATUS.host_cut not set after a cut copy");
    if (env.cif.irq !== 1'b1) env.fail("irq low with host_cut set and enabled");
    expect_write(RegIrqEnable, 32'h0);
    env.cycles(3);
    if (env.cif.irq !== 1'b0) env.fail("irq high with every cause disabled");
    expect_write(RegIrqEnable, 32'h1);
    env.cycles(3);
    if (env.cif.irq !== 1'b1) env.fail("irq low after the cause was enabled again");
    expect_write(RegIrqStatus, 32'h1);
    env.cycles(3);
    if (env.cif.irq !== 1'b0) env.fail("irq high after the cause was cleared");
    expect_read(RegIrqStatus, 32'h0);
    env.host.stall_percent = 0;
    env.drain();
    env.check_counters();
    expect_read(RegBufFree, 32'd512);
  endtask

  // Registers of the lookup path: reset values and fields
  task lookup_registers();
    bit [31:0] hash_reset[4] = '{32'h9E3779B9, 32'h7F4A7C15, 32'h85EBCA6B, 32'hC2B2AE35};
    bit [31:0] timeout_reset[8] = '{32'd5, 32'd3600, 32'd60, 32'd10, 32'd30, 32'd180, 32'd30,
                                    32'd300};
    expect_read(RegOccupancy, 32'h0);
    for (int w = 0; w < 4; w++) expect_read(RegHashKeyBase + 16'(4 * w), hash_reset[w]);
    for (int t = 0; t < 8; t++) expect_read(RegTimeoutBase + 16'(4 * t), timeout_reset[t]);
    expect_read(RegEvictIdle, 32'd10);
    expect_read(RegRandomLimit, VfwCfgDefault.buckets * Ways * 3 / 4);
    expect_read(RegMissCap, 32'd24);
    expect_read(RegEventMask, 32'hE);
    expect_read(RegEventDrops, 32'h0);

    // Field widths
    for (int t = 0; t < 8; t++) begin
      expect_write(RegTimeoutBase + 16'(4 * t), 32'hABCD_0000 | 32'(t + 1));
      expect_read(RegTimeoutBase + 16'(4 * t), 32'(t + 1));
      expect_write(RegTimeoutBase + 16'(4 * t), timeout_reset[t]);
    end
    expect_write(RegMissCap, 32'h0000_00C5);
    expect_read(RegMissCap, 32'h5);
    expect_write(RegMissCap, 32'h0);
    expect_read(RegMissCap, 32'h5);
    expect_write(RegMissCap, 32'd24);
    expect_write(RegEventMask, 32'h0);
    expect_read(RegEventMask, 32'h0);
    expect_write(RegEventMask, 32'hE);
    // A hash key is written only while STATUS.table_empty is 1
    begin
      bit [31:0] status;
      env.read(RegStatus, status);
      if (status[StatusTableEmpty]) begin
        expect_write(RegHashKeyBase, 32'h1234_5678);
        expect_read(RegHashKeyBase, 32'h1234_5678);
        expect_write(RegHashKeyBase, hash_reset[0]);
      end else begin
        expect_write(RegHashKeyBase, 32'h1234_5678, 2'b10);
        expect_read(RegHashKeyBase, hash_reset[0]);
      end
    end
    expect_write(RegOccupancy, 32'hFFFF);
    expect_read(RegOccupancy, 32'h0);
  endtask

  // Transfers cut by reset are abandoned without a response, and a counter
  // read during the clearing pass is answered when it ends (registers
  // section 5).
  task reset_access();
    virtual vfw_tb_axil_if bus = env.axil.vif;
    int                    stray = 0;
    longint                counter;
    start_clean();
    for (int round = 0; round < 6; round++) begin
      bit read_side = round[0];
      int hold = round / 2;
      env.axil.idle_bus();
      env.cycles(2);
      if (read_side) begin
        bus.arvalid <= 1;
        bus.araddr  <= RegId;
        do env.cycles(1); while (!bus.arready);
        bus.arvalid <= 0;
      end else begin
        bus.awvalid <= 1;
        bus.awaddr  <= vfw_regs::zone_addr(4);
        bus.wvalid  <= 1;
        bus.wdata   <= 32'h22;
        bus.wstrb   <= 4'hf;
        do env.cycles(1); while (!(bus.awready && bus.wready));
        bus.awvalid <= 0;
        bus.wvalid  <= 0;
      end
      env.cycles(hold);
      env.reset(3);
      bus.bready <= 1;
      bus.rready <= 1;
      repeat (40) begin
        env.cycles(1);
        if (bus.bvalid || bus.rvalid) stray++;
      end
      bus.bready <= 0;
      bus.rready <= 0;
      env.read_counter(round % 2, CntRxFrames, counter);
      if (counter != 0) env.fail($sformatf("rx_frames %0d after reset", counter));
      expect_read(vfw_regs::zone_addr(4), 32'h10);
    end
    if (stray != 0) env.fail($sformatf("%0d response cycles after transfers cut by reset", stray));
  endtask

  // ==========================================================================
  // Mixed traffic, used from a random initial state
  // ==========================================================================

  task smoke();
    start_clean();
    settle_table();
    zone_plan();
    env.set_ctrl(1);
    for (int i = 0; i < 300; i++) begin
      env.send(0, classify_frame(0, 1514));
      env.send(1, classify_frame(1, 1514));
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Constrained-random regression with backpressure everywhere
  // ==========================================================================

  task random_config();
    vfw_random_config cfg = new();
    if (!cfg.randomize()) env.fail("configuration randomize failed");
    for (int z = 0; z < Zones; z++) env.set_zone(z, cfg.mode[z], cfg.non_ip[z], cfg.mirror[z]);
    for (int p = 0; p < Ports; p++) begin
      for (int i = 0; i < VlanMapEntries; i++)
        env.set_vlan(p, i, cfg.valid[p][i], cfg.vid[p][i], cfg.vlan_zone[p][i]);
      env.set_zone_defaults(p, cfg.untagged[p], cfg.default_zone[p]);
    end
    env.set_ctrl(cfg.fail_open);
  endtask

  task random_mix();
    start_clean();
    settle_table();
    env.sb.allow_host_cut = 1;
    env.events.stall_percent = 50;
    for (int phase = 0; phase < 3; phase++) begin
      int frames = 250;
      random_config();
      env.host.stall_percent = $urandom_range(0, 3) * 30;
      env.tx[0].stall_percent = $urandom_range(0, 1) * 20;
      env.tx[1].stall_percent = $urandom_range(0, 1) * 20;
      env.cycles(10);
      for (int k = 0; k < 3; k++)
        env.tx[$urandom_range(0, 1)].add_pause(env.cif.cycle + $urandom_range(100, 3000),
                                                $urandom_range(1, 40));
      for (int i = 0; i < frames; i++) begin
        for (int p = 0; p < Ports; p++) begin
          int        length = gen.random_length(75);
          vfw_packet pkt = gen.mix(gen.random_kind(), length, $urandom_range(0, 2),
                                   12'($urandom_range(1, 14)));
          vfw_frame  f = pkt.build(p);
          f.error = ($urandom_range(0, 19) == 0);
          f.min_period = $urandom_range(0, 1) ? 0 : f.beats() + $urandom_range(0, 6);
          env.send(p, f);
        end
      end
      env.drain();
    end
    env.host.stall_percent = 0;
    env.tx[0].stall_percent = 0;
    env.tx[1].stall_percent = 0;
    env.check_counters();
  endtask

  // ==========================================================================
  // Lookup path: each test starts from a ready table
  // ==========================================================================

  // The table is ready once the walk and the loader's tables are done
  // (section 3.4).
  task need_table(vfw_zone_mode_e mode);
    bit ready;
    start_clean();
    zones_all(mode, ACT_DROP);
    if (plusarg_int("MODEL_ONLY", 0) != 0) begin
      env.model.table_ready = 1;
      return;
    end
    env.wait_table_ready(TableInitCycles, ready);
    if (!ready) env.fail("STATUS.table_ready did not rise after reset");
  endtask

  // A fresh build of the set into the lowest free slots, committed. With
  // +MODEL_ONLY the rules go to the model alone, so that the stimulus of a
  // lookup test can be run against the model without the loader.
  task load_rules(vfw_rule rules[$], output bit loaded);
    loader.model_only = (plusarg_int("MODEL_ONLY", 0) != 0);
    loader.load_fresh(rules, loaded);
  endtask

  function vfw_rule allow_all();
    vfw_rule r = new();
    r.action = ACT_FORWARD;
    return r;
  endfunction

  function vfw_frame tcp(int port, bit [31:0] src, bit [31:0] dst, bit [15:0] sport,
                         bit [15:0] dport, byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                         int payload = 0, int wscale = -1);
    vfw_packet pkt = new();
    pkt.l3        = L3_IPV4;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = {96'h0, src};
    pkt.dst_addr  = {96'h0, dst};
    pkt.src_port  = sport;
    pkt.dst_port  = dport;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.window    = 16'h8000;
    pkt.payload   = payload;
    pkt.frame_len = 60;
    if (wscale >= 0) pkt.set_wscale(wscale);
    return pkt.build(port);
  endfunction

  // Start a stateful test: ready table and an allow-all rule set
  task stateful_setup(output bit ok);
    vfw_rule rules[$];
    need_table(ZONE_STATEFUL);
    rules.push_back(allow_all());
    load_rules(rules, ok);
  endtask

  // One TCP endpoint pair, A on port 0 and B on port 1
  bit [31:0] host_a = 32'h0a00_0001;
  bit [31:0] host_b = 32'h0a00_0002;

  function vfw_frame a_to_b(byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                            int payload = 0, int wscale = -1);
    return tcp(0, host_a, host_b, 16'd40000, 16'd80, flags, seq, ack, payload, wscale);
  endfunction

  function vfw_frame b_to_a(byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                            int payload = 0, int wscale = -1);
    return tcp(1, host_b, host_a, 16'd80, 16'd40000, flags, seq, ack, payload, wscale);
  endfunction

  // Frames spaced so that each is decided before the next arrives
  task send_spaced(vfw_frame f, int gap = 80);
    env.send(f.port, f);
    env.cycles(gap + f.beats());
  endtask

  task handshake(bit [31:0] a_seq, bit [31:0] b_seq);
    send_spaced(a_to_b(8'h02, a_seq, 0, 0, 7));
    send_spaced(b_to_a(8'h12, b_seq, a_seq + 1, 0, 7));
    send_spaced(a_to_b(8'h10, a_seq + 1, b_seq + 1));
  endtask

  // SYN-ACK arriving on the other port before the SYN has committed: the
  // SYN is 1,400 bytes, so its last beat is still due when the SYN-ACK is
  // decided (sections 7.4 and 7.6).
  task syn_ack_early();
    bit ok;
    stateful_setup(ok);
    if (ok) begin
      vfw_frame syn = a_to_b(8'h02, 100, 0, 1400, 7);
      env.send(0, syn);
      env.cycles(20);
      env.send(1, b_to_a(8'h12, 500, 101 + 1400, 0, 7));
      env.cycles(200);
      send_spaced(a_to_b(8'h10, 101 + 1400, 501));
      send_spaced(b_to_a(8'h18, 501, 101 + 1400, 100));
      finish_traffic();
      check_all_forwarded();
    end
  endtask

  // Every TCP frame of the test left on TX
  task check_all_forwarded();
    for (int p = 0; p < Ports; p++) foreach (env.sb.items[p][i])
      if (!env.sb.items[p][i].tx_seen)
        env.fail($sformatf("%s did not leave (reason %s)", env.sb.items[p][i].frame.describe(),
                           env.sb.items[p][i].decision.reason.name()));
  endtask

  // Segments ending with an FCS error: a short one is dropped as rx_error and
  // a long one leaves with its error flag, and neither moves the state
  // (section 7.6). A SYN in error leaves no connection behind (section 7.4).
  task fcs_segment();
    bit ok;
    stateful_setup(ok);
    if (ok) begin
      vfw_frame f;
      f = a_to_b(8'h02, 1000, 0);
      f.error = 1;
      send_spaced(f);
      send_spaced(a_to_b(8'h10, 1001, 0));
      handshake(1000, 5000);
      f = a_to_b(8'h18, 1001, 5001, 40);
      f.error = 1;
      send_spaced(f);
      f = a_to_b(8'h18, 1001, 5001, 8000);
      f.error = 1;
      send_spaced(f, 20);
      f = a_to_b(8'h19, 1001, 5001, 10);
      send_spaced(f);
      send_spaced(b_to_a(8'h11, 5001, 1012));
      send_spaced(a_to_b(8'h10, 1012, 5002));
      finish_traffic();
    end
  endtask

  // A commit while lookups are in flight, in keep and revalidate mode
  task commit_in_flight();
    bit      ok;
    vfw_rule rules[$];
    stateful_setup(ok);
    if (ok) begin
      handshake(1000, 5000);
      for (int mode = 0; mode < 2; mode++) begin
        vfw_rule deny = new();
        deny.action = ACT_DROP;
        deny.dport_lo = 80;
        deny.dport_hi = 80;
        rules.delete();
        rules.push_back(deny);
        rules.push_back(allow_all());
        env.set_ctrl(0, mode);
        // ACKs every 40 cycles or so, so that lookups run through the load
        for (int i = 0; i < 200; i++) begin
          vfw_frame f = a_to_b(8'h10, 1001, 5001);
          f.min_period = 40;
          env.send(0, f);
        end
        load_rules(rules, ok);
        if (!ok) break;
        env.drain();
        send_spaced(a_to_b(8'h10, 1001, 5001));
      end
      finish_traffic();
      print_outcomes("COMMIT");
    end
  endtask

  // Fill the table under each overflow policy. Which insert finds both
  // buckets full depends on the keyed hashes, so past 3/4 occupancy an
  // insert may be refused (section 7.9); the model accepts both outcomes.
  task table_full();
    bit ok;
    stateful_setup(ok);
    // Random SYNs at line rate on both ports offer twice the ACL rate. Each
    // port's misses may hold 24 tracker entries, served one lookup in 8
    // cycles while both ports flood, so a miss can wait about 190 cycles,
    // close to the 247 cycles that 64 frames take. The window may then fill,
    // and window_full is accepted and printed.
    env.model.busy_possible = 1;
    env.sb.port_window_full = '{1, 1};
    if (ok) begin
      for (int policy = 0; policy < 3; policy++) begin
        env.set_ctrl(0, 0, vfw_overflow_e'(policy));
        for (int i = 0; i < 17000; i++) begin
          vfw_frame f = tcp(i % 2, $urandom(), $urandom(), 16'($urandom()), 80, 8'h02,
                            $urandom(), 0);
          env.send(i % 2, f);
        end
        env.drain();
        begin
          longint counts[4];
          bit [31:0] occupancy;
          env.read_counter(0, DROP_WINDOW_FULL, counts[0]);
          env.read_counter(1, DROP_WINDOW_FULL, counts[1]);
          env.read_counter(0, DROP_TABLE_FULL, counts[2]);
          env.read_counter(1, DROP_TABLE_FULL, counts[3]);
          env.read(RegOccupancy, occupancy);
          $display("TABLE: policy %0d, so far window_full %0d and %0d, table_full %0d and %0d, OCCUPANCY %0d",
                   policy, counts[0], counts[1], counts[2], counts[3], occupancy);
        end
      end
      env.check_counters();
    end
  endtask

  // UDP first frames of one flow in both directions in one cycle, with a
  // rule that allows A to B only, in a stateful and then a stateless zone.
  // Whichever frame reaches the lookup first is the originator (section
  // 7.5): if B to A comes first it is denied by no rule matching, otherwise
  // it is the reply of the connection A to B opened.
  task both_directions();
    bit      ok;
    vfw_rule rules[$];
    vfw_rule allow = new();
    need_table(ZONE_STATEFUL);
    allow.src_value = {80'h0, 16'hffff, host_a};
    allow.src_mask  = '1;
    rules.push_back(allow);
    load_rules(rules, ok);
    for (int mode = 0; ok && mode < 2; mode++) begin
      vfw_packet        a = gen.base(60);
      vfw_packet        b = gen.base(60);
      vfw_frame         fa, fb;
      vfw_tb_decision_t deny;
      zones_all(mode == 0 ? ZONE_STATEFUL : ZONE_STATELESS, ACT_DROP);
      a.src_addr = host_a;
      a.dst_addr = host_b;
      b.src_addr = host_b;
      b.dst_addr = host_a;
      b.src_port = a.dst_port;
      b.dst_port = a.src_port;
      fa = a.build(0);
      fb = b.build(1);
      env.send(0, fa);
      env.send(1, fb);
      env.cycles(4);
      deny = '{action: ACT_DROP, mirror: 0, reason: DROP_ACL_DENY, source: SRC_DEFAULT, zone: 0,
               rule_valid: 0, rule: 0, generation: env.model.generation};
      if (mode == 0) env.sb.allow_outcome(fb, deny);
      env.drain();
      if (!env.sb.items[0][env.sb.items[0].size() - 1].tx_seen)
        env.fail("A to B was not forwarded although its rule allows it");
    end
    if (ok) env.check_counters();
  endtask

  // One TCP flow at line rate in both directions with FIN and RST mid-stream
  task tcp_bidir();
    bit ok;
    stateful_setup(ok);
    if (ok) begin
      bit [31:0] a_seq = 1001, b_seq = 5001;
      handshake(1000, 5000);
      for (int i = 0; i < 2000; i++) begin
        env.send(0, a_to_b(8'h10, a_seq, b_seq, 6));
        env.send(1, b_to_a(8'h10, b_seq, a_seq, 6));
        a_seq += 6;
        b_seq += 6;
      end
      env.send(0, a_to_b(8'h11, a_seq, b_seq));
      env.send(1, b_to_a(8'h14, b_seq, a_seq + 1));
      for (int i = 0; i < 50; i++) env.send(0, a_to_b(8'h10, a_seq + 1, b_seq, 6));
      finish_traffic();
    end
  endtask

  // Flush under traffic: frames of the flushed table drop as not_ready, the
  // table comes back ready, and established flows must start again
  task flush_traffic();
    bit ok;
    stateful_setup(ok);
    if (ok) begin
      handshake(1000, 5000);
      for (int i = 0; i < 100; i++) env.send(0, a_to_b(8'h10, 1001, 5001, 9000));
      env.cycles(2000);

      // From the flush request until STATUS shows the table ready again, a
      // frame may meet the connection or the table not ready, and frames
      // after that find no connection (sections 7.7 and 7.9)
      env.model.flushing = 1;
      env.cycles(48);
      env.set_ctrl(0, 0, OVERFLOW_REFUSE, 1);
      begin
        bit [31:0] status;
        int        waited = 0;
        do begin
          env.read(RegStatus, status);
          waited += 8;
          env.cycles(8);
        end while (status[StatusTableReady] && waited < 4000);
        if (status[StatusTableReady]) env.fail("STATUS.table_ready stayed high after the flush");
      end
      env.wait_table_ready(TableInitCycles * 4, ok);
      env.model.flush_done();
      if (!ok) env.fail("table not ready after the flush");
      finish_traffic();
      print_outcomes("FLUSH");
      check_occupancy("after the flush");
    end
  endtask

  // Connection-table ways the model holds. A new flow whose insert the
  // specification leaves open (a commit window, classifier_busy, a full
  // table) counts when its first frame left.
  function int expected_occupancy();
    int ways = 0;
    bit left[int];
    foreach (env.sb.items[p]) foreach (env.sb.items[p][i])
      if (env.sb.items[p][i].tx_seen || env.sb.items[p][i].host_seen)
        left[env.sb.items[p][i].frame.id] = 1;
    foreach (env.model.conns[key])
      if (!env.model.open_create.exists(key)) ways += env.model.conns[key].ipv6 ? 2 : 1;
    foreach (env.model.open_create[key])
      if (left.exists(env.model.open_create[key].id)) ways += env.model.open_create_ipv6[key] ? 2 : 1;
    return ways;
  endfunction

  task check_occupancy(string when);
    bit [31:0] word;
    int        wanted = expected_occupancy();
    longint    refused[Ports];
    foreach (refused[p]) env.read_counter(p, DROP_TABLE_FULL, refused[p]);
    $display("OCCUPANCY: inserts refused as table_full %0d and %0d", refused[0], refused[1]);
    env.read(RegOccupancy, word);
    $display("OCCUPANCY: %s %0d ways, model %0d (%0d connections, %0d whose insert was open)",
             when, word[15:0], wanted, env.model.conns.num(), env.model.open_create.num());
    if (word[15:0] != wanted)
      env.fail($sformatf("OCCUPANCY %0d %s, the model holds %0d ways", word[15:0], when, wanted));
  endtask

  // Random-tuple SYN flood on port 1 while port 0 carries established hits at
  // line rate (section 12). Port 0 must lose nothing, and the ACL must look
  // up at least one miss every four cycles. The lookups are what the ports
  // show: flood SYNs that were not dropped as classifier_busy, each of which
  // created a connection or was denied by rule 0. The window runs from the
  // first flood SYN's first beat to the last one's. The misses still queued
  // when it closes, at most one port's tracker share, are counted in it, and
  // the first miss path after its start is not subtracted.
  //
  // A fresh build is begun before the flood and its add waits for an idle
  // ACL cycle, so the rate is measured with a load pending. The build is
  // committed after the flood.
  task syn_flood();
    bit       ok;
    bit       load_done;
    longint   load_end;
    longint   busy, denied;
    int       floods = plusarg_int("FLOODS", 4000);
    int       created = 0;
    longint   window;
    real      rate;
    vfw_rule  rules[$];
    vfw_rule  deny = new();
    vfw_frame first_flood, last_flood;
    stateful_setup(ok);
    if (!ok) return;
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd8192;
    deny.dport_hi    = 16'd16383;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    handshake(1000, 5000);
    env.model.busy_port[1] = 1;

    fork
      begin
        bit      build_ok;
        vfw_rule extra = allow_all();
        loader.begin_build(1, build_ok);
        if (build_ok) loader.add(loader.free_slot(), deny, build_ok);
        if (build_ok) loader.add(loader.free_slot(), extra, build_ok);
        load_done = 1;
        load_end  = env.cif.cycle;
      end
    join_none

    for (int i = 0; i < floods; i++) begin
      vfw_frame flood = tcp(1, $urandom(), $urandom(), 16'($urandom()), 16'($urandom()), 8'h02,
                            $urandom(), 0);
      env.send(0, a_to_b(8'h10, 1001 + 6 * i, 5001, 6));
      env.send(1, flood);
      if (i == 0) first_flood = flood;
      last_flood = flood;
    end
    while (!env.rx[1].idle()) env.cycles(1);
    finish_traffic();
    while (!load_done) env.cycles(16);
    $display("LOAD: pending build ended %0d cycles after the last flood SYN began",
             load_end - last_flood.first_cycle);
    if (loader.build_open) loader.commit(ok);

    env.read_counter(1, DROP_CLASSIFIER_BUSY, busy);
    env.read_counter(1, DROP_ACL_DENY, denied);
    foreach (env.sb.items[1][i]) if (env.sb.items[1][i].tx_seen &&
                                      env.sb.items[1][i].frame.first_cycle >= first_flood.first_cycle)
      created++;
    window = last_flood.first_cycle - first_flood.first_cycle;
    rate = real'(floods - busy) / real'(window);
    $display("FLOOD: %0d SYNs in %0d cycles: %0d created, %0d denied, %0d classifier_busy",
             floods, window, created, denied, busy);
    $display("FLOOD: %0.4f lookups per cycle, %0.2f million per second at 575 MHz", rate,
             rate * 575.0);
    if (created + denied + busy != floods)
      env.fail($sformatf("flood SYNs: %0d created + %0d denied + %0d busy is not %0d", created,
                         denied, busy, floods));
    if (rate < 0.25) env.fail($sformatf("ACL rate %0.4f per cycle, target 0.25", rate));
    foreach (env.sb.items[0][i])
      if (!env.sb.items[0][i].tx_seen) env.fail("port 0 lost a frame during the flood");
    check_occupancy("after the flood");
  endtask

  // ==========================================================================
  // Flow-state model cases (Flow-State Model Directed Tests, section 2)
  // ==========================================================================

  // Hosts A (port 0 side) and B (port 1 side) in both address families
  bit [127:0] a6 = 128'h2001_0db8_0000_0000_0000_0000_0000_000a;
  bit [127:0] b6 = 128'h2001_0db8_0000_0000_0000_0000_0000_000b;
  bit [127:0] a4 = {80'h0, 16'hffff, 32'h0a00_0001};
  bit [127:0] b4 = {80'h0, 16'hffff, 32'h0a00_0002};

  // Key 0 is TCP over IPv6, A port 1024 to B port 80. A long frame is 1,518
  // bytes on the wire.
  function vfw_frame key0(bit from_a, byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                          bit long_frame = 0, bit [15:0] a_port = 16'd1024);
    vfw_packet pkt = new();
    pkt.l3        = L3_IPV6;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = from_a ? a6 : b6;
    pkt.dst_addr  = from_a ? b6 : a6;
    pkt.src_port  = from_a ? a_port : 16'd80;
    pkt.dst_port  = from_a ? 16'd80 : a_port;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.window    = 16'hffff;
    pkt.frame_len = long_frame ? 1514 : 60;
    pkt.payload   = long_frame ? 1514 - 14 - 40 - 20 : 0;
    return pkt.build(from_a ? 0 : 1);
  endfunction

  // Key 1 is UDP over IPv4, A port 2000 to B port 53
  function vfw_frame key1(bit from_a, bit long_frame = 0);
    vfw_packet pkt = new();
    pkt.protocol  = ProtoUdp;
    pkt.src_addr  = from_a ? a4 : b4;
    pkt.dst_addr  = from_a ? b4 : a4;
    pkt.src_port  = from_a ? 16'd2000 : 16'd53;
    pkt.dst_port  = from_a ? 16'd53 : 16'd2000;
    pkt.frame_len = long_frame ? 1514 : 60;
    return pkt.build(from_a ? 0 : 1);
  endfunction

  // Rules allowing every protocol between A and B, both directions and
  // both families (the setup table allows TCP and UDP, which these cover)
  task flow_setup(output bit ok);
    vfw_rule rules[$];
    bit [127:0] src[4] = '{a6, b6, a4, b4};
    bit [127:0] dst[4] = '{b6, a6, b4, a4};
    need_table(ZONE_STATEFUL);
    env.set_ctrl(0);
    for (int i = 0; i < 4; i++) begin
      vfw_rule r = new();
      r.src_value = src[i];
      r.src_mask  = '1;
      r.dst_value = dst[i];
      r.dst_mask  = '1;
      rules.push_back(r);
    end
    load_rules(rules, ok);
  endtask

  task key0_established(bit [31:0] a_seq, bit [31:0] b_seq, bit [15:0] a_port = 16'd1024);
    send_spaced(key0(1, 8'h02, a_seq, 0, 0, a_port));
    send_spaced(key0(0, 8'h12, b_seq, a_seq + 1, 0, a_port));
    send_spaced(key0(1, 8'h10, a_seq + 1, b_seq + 1, 0, a_port));
  endtask

  function vfw_sb_item last_item(int port);
    return env.sb.items[port][env.sb.items[port].size() - 1];
  endfunction

  task expect_last(int port, vfw_action_e action, vfw_reason_e reason, string what);
    vfw_sb_item e = last_item(port);
    if (e.decision.action != action || e.decision.reason != reason)
      env.fail($sformatf("%s: the model decides %s %s, the case expects %s %s", what,
                         e.decision.action.name(), e.decision.reason.name(), action.name(),
                         reason.name()));
  endtask

  task flow_cases();
    int number = plusarg_int("CASE", 1);
    bit ok;
    env.test_name = $sformatf("flow_case_%0d", number);
    flow_setup(ok);
    if (!ok) return;
    case (number)
      1: flow_case_stray();
      2: flow_case_invalid_behind_syn();
      3: flow_case_syn_error();
      4: flow_case_aging();
      5: flow_case_evict();
      6: flow_case_keep_commit();
      7: flow_case_both_ports();
      8: flow_case_same_port();
      9: flow_case_other_port();
      default: env.fail($sformatf("no flow case %0d", number));
    endcase
    finish_traffic();
  endtask

  // 2.1 A SYN right behind a stray SYN+ACK of its key opens the connection
  task flow_case_stray();
    env.send(0, key0(1, 8'h12, 5000, 77));
    env.send(0, key0(1, 8'h02, 1000, 0));
    env.cycles(100);
    expect_last(0, ACT_FORWARD, DROP_NONE, "SYN behind a stray SYN+ACK");
    send_spaced(key0(0, 8'h12, 9000, 1001));
    expect_last(1, ACT_FORWARD, DROP_NONE, "reply SYN+ACK");
    send_spaced(key0(1, 8'h10, 1001, 9001));
    expect_last(0, ACT_FORWARD, DROP_NONE, "ACK");
  endtask

  // 2.2 An invalid segment right behind an allowed SYN leaves it in syn_sent
  task flow_case_invalid_behind_syn();
    for (int round = 0; round < 2; round++) begin
      bit [15:0] a_port = 16'(1024 + round);
      env.send(0, key0(1, 8'h02, 1000, 0, 0, a_port));
      if (round == 0) env.send(0, key0(1, 8'h04, 1000 + 32'h4000_0000, 0, 0, a_port));
      else env.send(0, key0(1, 8'h12, 3000, 1001, 0, a_port));
      env.cycles(100);
      expect_last(0, ACT_DROP, DROP_TCP_INVALID, "segment behind the SYN");
      send_spaced(key0(0, 8'h12, 9000, 1001, 0, a_port));
      expect_last(1, ACT_FORWARD, DROP_NONE, "in-window SYN+ACK after it");
    end
  endtask

  // 2.3 A long SYN ending in error: the SYN+ACK decided before its last beat
  // is forwarded, and the ACK afterwards finds no connection
  task flow_case_syn_error();
    vfw_frame syn = key0(1, 8'h02, 1000, 0, 1);
    syn.error = 1;
    env.send(0, syn);
    env.cycles(10);
    env.send(1, key0(0, 8'h12, 9000, 1001 + 1514 - 74));
    env.cycles(300);
    expect_last(1, ACT_FORWARD, DROP_NONE, "SYN+ACK against the provisional entry");
    send_spaced(key0(1, 8'h10, 1001, 9001));
    expect_last(0, ACT_DROP, DROP_TCP_NO_CONN, "ACK after the errored SYN");
    if (env.sb.creates != 0) env.fail("a create event for a SYN that ended in error");
  endtask

  // 2.4 and 2.5 need the sweeper's registers and events, and are written in
  // the sweeper tests (vfw_sweep_tests), which the selection gives these cases
  virtual task flow_case_aging();
    env.fail("case 2.4 runs in the sweeper tests");
  endtask

  virtual task flow_case_evict();
    env.fail("case 2.5 runs in the sweeper tests");
  endtask

  // 2.6 Keep commit against a RST: the same rule set is committed in keep
  // mode, a RST goes through during the walk, and the ACK after the walk
  // meets the closed connection. The walk's visit of key 0 cannot be seen at
  // the ports, so the RST is swept over 64 cycles after the commit.
  task flow_case_keep_commit();
    for (int offset = 0; offset < 64; offset += 8) begin
      bit        ok;
      vfw_rule   rules[$];
      bit [15:0] a_port = 16'(4000 + offset);
      key0_established(1000, 9000, a_port);
      env.set_ctrl(0, 0);
      rules = env.model.rules[env.model.generation];
      load_rules(rules, ok);
      if (!ok) return;
      env.cycles(offset);
      send_spaced(key0(1, 8'h04, 1001, 0, 0, a_port));
      expect_last(0, ACT_FORWARD, DROP_NONE, $sformatf("RST at offset %0d", offset));
      env.cycles(500);
      send_spaced(key0(1, 8'h10, 1001, 9001, 0, a_port));
      expect_last(0, ACT_DROP, DROP_TCP_INVALID, "ACK after the walk");
    end
  endtask

  // 2.7 One flow from both ports, the short frame just after the long one's
  // last beat, at offsets of 0 to 8 cycles; UDP on key 1 then TCP on key 0
  task flow_case_both_ports();
    send_spaced(key1(1));
    send_spaced(key1(0));
    for (int offset = 0; offset <= 8; offset++) begin
      vfw_frame long_frame = key1(0, 1);
      env.send(1, long_frame);
      env.cycles(long_frame.beats() - 14 + offset);
      env.send(0, key1(1));
      env.cycles(200);
      expect_last(0, ACT_FORWARD, DROP_NONE, $sformatf("UDP at offset %0d", offset));
    end
    for (int offset = 0; offset <= 8; offset++) begin
      bit [15:0] a_port = 16'(3000 + offset);
      vfw_frame  data;
      key0_established(1000, 9000, a_port);
      data = key0(0, 8'h18, 9001, 1001, 1, a_port);
      env.send(1, data);
      env.cycles(data.beats() - 14 + offset);
      env.send(0, key0(1, 8'h04, 1001, 0, 0, a_port));
      env.cycles(200);
      expect_last(0, ACT_FORWARD, DROP_NONE, $sformatf("RST at offset %0d", offset));
      expect_last(1, ACT_FORWARD, DROP_NONE, $sformatf("data at offset %0d", offset));
      send_spaced(key0(1, 8'h10, 1001, 9001 + 1514 - 74, 0, a_port));
      expect_last(0, ACT_DROP, DROP_TCP_INVALID, "ACK on the closed connection");
    end
  endtask

  // 2.8 A 64-byte ACK right behind a long RST on the same port sees the
  // closed state, while port 1 keeps the lookups busy
  task flow_case_same_port();
    key0_established(1000, 9000);
    env.send(0, key0(1, 8'h04, 1001, 0, 1));
    env.send(0, key0(1, 8'h10, 1001, 9001));
    for (int i = 0; i < 40; i++) begin
      vfw_packet pkt = new();
      pkt.src_addr = b4;
      pkt.dst_addr = a4;
      pkt.src_port = 16'(5000 + i);
      pkt.dst_port = 16'd7;
      env.send(1, pkt.build(1));
    end
    env.cycles(400);
    expect_last(0, ACT_DROP, DROP_TCP_INVALID, "ACK behind the long RST");
  endtask

  // 2.9 An ACK from the other port whose lookup falls 0 to 8 cycles after a
  // long RST's last beat. The lookup time is taken as 14 cycles after the
  // first beat. The window in which either verdict is correct is not stated
  // in the specification, so the model accepts both while the RST's last
  // beat lies within its check window of the ACK's first beat. An ACK well
  // after the RST must be dropped.
  task flow_case_other_port();
    for (int distance = 0; distance <= 8; distance++) begin
      bit [15:0] a_port = 16'(5000 + distance);
      vfw_frame  rst;
      key0_established(1000, 9000, a_port);
      rst = key0(1, 8'h04, 1001, 0, 1, a_port);
      env.send(0, rst);
      env.cycles(rst.beats() - 14 + distance);
      env.send(1, key0(0, 8'h10, 9001, 1001, 0, a_port));
      env.cycles(200);
      expect_last(0, ACT_FORWARD, DROP_NONE, $sformatf("RST at distance %0d", distance));
      send_spaced(key0(0, 8'h10, 9001, 1001, 0, a_port));
      expect_last(1, ACT_DROP, DROP_TCP_INVALID, "ACK well after the RST");
    end
  endtask
endclass
