// ============================================================================
// vfw_tb_selftest.sv : checks of the testbench classes without the engine
// ============================================================================

`timescale 1ns / 1ps

module vfw_tb_selftest;
  import vfw_pkg::*;
  import vfw_tb_pkg::*;

  logic clk;
  int   errors;

  initial clk = 1'b0;
  always #0.87 clk = ~clk;

  vfw_tb_clk_if  cif (.clk(clk));
  vfw_tb_axis_if drive (.clk(clk));
  vfw_tb_axis_if loop (.clk(clk));
  vfw_tb_axis_if source (.clk(clk));

  // Driver output seen by an always-ready sink
  assign loop.tvalid = drive.tvalid;
  assign loop.tdata  = drive.tdata;
  assign loop.tkeep  = drive.tkeep;
  assign loop.tlast  = drive.tlast;
  assign loop.tuser  = drive.tuser;

  function automatic void check(bit condition, string text);
    if (!condition) begin
      errors++;
      $error("selftest: %s", text);
    end
  endfunction

  function automatic string hex(vfw_frame f, int first, int count);
    string text = "";
    for (int i = first; i < first + count; i++) text = {text, $sformatf("%02h", f.bytes[i])};
    return text;
  endfunction

  // ==========================================================================
  // Builder bytes against hand-computed headers
  // ==========================================================================

  task automatic builder_bytes();
    vfw_packet pkt = new();
    vfw_frame  f;
    pkt.frame_len = 60;
    f = pkt.build(0);
    check(f.length() == 60, $sformatf("IPv4 UDP length %0d", f.length()));
    check(hex(f, 0, 14) == "0200000000010200000000020800", {"L2 ", hex(f, 0, 14)});
    check(hex(f, 14, 20) == "4500002e12340000401154890a0000010a000002",
          {"IPv4 header ", hex(f, 14, 20)});
    check(hex(f, 34, 8) == "04000050001a0000", {"UDP header ", hex(f, 34, 8)});

    pkt = new();
    pkt.tags      = 2;
    pkt.tag_tpid  = '{16'h88A8, 16'h8100, 16'h8100};
    pkt.tag_vid   = '{12'h123, 12'hABC, 12'h0};
    pkt.l3        = L3_IPV6;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;
    pkt.dst_addr  = 128'h2001_0db8_0000_0000_0000_0000_0000_0002;
    pkt.tcp_flags = 8'h02;
    pkt.seq       = 32'h0102_0304;
    pkt.payload   = 10;
    pkt.add_ext(43, 16);
    pkt.set_wscale(7);
    f = pkt.build(1);
    // 22 L2 + 40 IPv6 + 16 routing + 24 TCP + 10 payload
    check(f.length() == 112, $sformatf("IPv6 TCP length %0d", f.length()));
    check(hex(f, 12, 10) == "88a8012381000abc86dd", {"tags ", hex(f, 12, 10)});
    check(hex(f, 22, 8) == "6000000000322b40", {"IPv6 fixed ", hex(f, 22, 8)});
    check(hex(f, 62, 2) == "0601", {"routing header ", hex(f, 62, 2)});
    check(hex(f, 78, 8) == "0400005001020304", {"TCP ports and seq ", hex(f, 78, 8)});
    check(hex(f, 90, 2) == "6002", {"TCP offset and flags ", hex(f, 90, 2)});
    check(hex(f, 98, 4) == "03030700", {"window scale ", hex(f, 98, 4)});
  endtask

  // ==========================================================================
  // Reference parse against each recipe's intent
  // ==========================================================================

  task automatic parse_recipes();
    vfw_traffic     gen = new();
    vfw_parse_model parser = new();
    vfw_zone_map_t  map = '0;
    vfw_tb_desc_t   d;
    vfw_packet      pkt;
    vfw_frame       f;
    int             seen[4];

    map.untagged_zone      = 4'd3;
    map.default_zone       = 4'd9;
    map.entries[2]         = '{valid: 1'b1, vid: 12'd100, zone: 4'd5};
    map.entries[4]         = '{valid: 1'b1, vid: 12'd100, zone: 4'd6};
    map.entries[1]         = '{valid: 1'b0, vid: 12'd100, zone: 4'd7};

    for (int i = 0; i < 300; i++) begin
      for (int recipe = 0; recipe < 6; recipe++) begin
        int length = gen.random_length(60);
        case (recipe)
          0: pkt = gen.ip(length, $urandom_range(0, 2), 12'd100);
          1: pkt = gen.non_ip(length, $urandom_range(0, 2), 12'd100);
          2: pkt = gen.malformed($urandom_range(0, 2), 12'd100, i % 12);
          3: pkt = gen.too_deep(length, $urandom_range(0, 2), 12'd100);
          4: pkt = gen.fragment(length, i % 2, $urandom_range(0, 2), 12'd100);
          default: pkt = (i % 2) ? gen.three_tags(length) : gen.tcp_past_depth(length + 200);
        endcase
        f = pkt.build(0);
        d = parser.parse(f, map);
        seen[d.status]++;
        if (d.status != gen.intended) $display("%s", hex(f, 0, f.length()));
        check(d.status == gen.intended, $sformatf("%s (%0d bytes): status %s, meant %s",
                                                  gen.recipe, f.length(), d.status.name(),
                                                  gen.intended.name()));
        if (recipe == 4 && d.status == PARSE_OK)
          check(d.frag == ((i % 2) ? FRAG_FIRST : FRAG_NONFIRST) && d.l4_valid == (i % 2),
                $sformatf("%s: frag %s l4_valid %0d", gen.recipe, d.frag.name(), d.l4_valid));
        if (pkt.tags == 0) check(d.zone == 3, "untagged zone");
        else if (recipe != 5) check(d.zone == 5, $sformatf("VID 100 zone %0d", d.zone));
      end
    end

    // Window scale, ports, addresses and an unmatched VID
    pkt = new();
    pkt.protocol  = ProtoTcp;
    pkt.tcp_flags = 8'h02;
    pkt.set_wscale(15, 9);
    pkt.tags      = 1;
    pkt.tag_vid   = '{12'd77, 12'd0, 12'd0};
    f = pkt.build(0);
    d = parser.parse(f, map);
    check(d.status == PARSE_OK && d.wscale_valid && d.wscale == 14 && d.zone == 9,
          $sformatf("wscale after 9 NOPs: valid %0d shift %0d zone %0d", d.wscale_valid,
                    d.wscale, d.zone));
    check(d.src_addr == {80'h0, 16'hffff, 32'h0a000001} && d.src_port == 1024 &&
          d.dst_port == 80 && d.payload_len == 0, "IPv4-mapped address and ports");
    pkt.set_wscale(3, 10);
    f = pkt.build(0);
    d = parser.parse(f, map);
    check(d.status == PARSE_OK && !d.wscale_valid, "wscale as the eleventh option");
    pkt.tcp_flags = 8'h10;
    pkt.set_wscale(3);
    f = pkt.build(0);
    d = parser.parse(f, map);
    check(!d.wscale_valid, "wscale without SYN");
    pkt = new();
    pkt.protocol  = ProtoIcmp;
    pkt.icmp_type = 8'd8;
    pkt.icmp_id   = 16'hbeef;
    f = pkt.build(0);
    d = parser.parse(f, map);
    check(d.src_port == 16'h0800 && d.dst_port == 16'hbeef, "ICMP echo ports");
    $display("SELFTEST: parse statuses ok %0d non-ip %0d malformed %0d too-deep %0d",
             seen[0], seen[1], seen[2], seen[3]);
  endtask

  // ==========================================================================
  // ICMP keys against hand-written endpoints
  // ==========================================================================

  function automatic vfw_frame icmp_frame(bit ipv6, bit from_a, byte unsigned kind,
                                          byte unsigned code, bit [15:0] id,
                                          bit non_first = 0);
    vfw_packet  pkt = new();
    bit [127:0] a = ipv6 ? 128'h2001_0db8_0000_0000_0000_0000_0000_000a : 128'hffff_0a01_0101;
    bit [127:0] b = ipv6 ? 128'h2001_0db8_0000_0000_0000_0000_0000_000b : 128'hffff_0a02_0202;
    pkt.l3        = ipv6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
    pkt.icmp_type = kind;
    pkt.icmp_code = code;
    pkt.icmp_id   = id;
    pkt.src_addr  = from_a ? a : b;
    pkt.dst_addr  = from_a ? b : a;
    if (non_first && ipv6) pkt.add_ext(44, 8, 185, 1);
    else if (non_first) begin
      pkt.frag_offset = 185;
      pkt.more_frags  = 1;
    end
    return pkt.build(from_a ? 0 : 1);
  endfunction

  function automatic vfw_tb_desc_t icmp_desc(bit ipv6, bit from_a, byte unsigned kind,
                                             byte unsigned code, bit [15:0] id,
                                             bit non_first = 0);
    vfw_parse_model parser = new();
    vfw_zone_map_t  map = '0;
    return parser.parse(icmp_frame(ipv6, from_a, kind, code, id, non_first), map);
  endfunction

  // One frame's key: lower and upper {address, port} and the direction
  function automatic void key_check(vfw_tb_desc_t d, bit [127:0] lower_addr,
                                    bit [15:0] lower_port, bit [127:0] upper_addr,
                                    bit [15:0] upper_port, bit from_upper, string what);
    vfw_tb_event e = new();
    vfw_model    model = new();
    bit          upper;
    string       key = model.key_of(d, upper);
    e.set_key(d);
    check(e.lower_addr == lower_addr && e.lower_port == lower_port &&
          e.upper_addr == upper_addr && e.upper_port == upper_port && upper == from_upper &&
          key == $sformatf("0/%0h/%0h/%0h", d.protocol, {lower_addr, lower_port},
                           {upper_addr, upper_port}),
          $sformatf("%s: lower %032h.%04h upper %032h.%04h upper direction %0d", what,
                    e.lower_addr, e.lower_port, e.upper_addr, e.upper_port, upper));
  endfunction

  task automatic icmp_keys();
    bit [127:0] a4 = 128'hffff_0a01_0101;
    bit [127:0] b4 = 128'hffff_0a02_0202;
    bit [127:0] a6 = 128'h2001_0db8_0000_0000_0000_0000_0000_000a;
    bit [127:0] b6 = 128'h2001_0db8_0000_0000_0000_0000_0000_000b;
    bit [15:0]  ids[3] = '{16'h1234, 16'h0800, 16'h0000};
    foreach (ids[i]) begin
      key_check(icmp_desc(0, 1, 8, 0, ids[i]), a4, 16'h0800, b4, ids[i], 0, "A's echo request");
      key_check(icmp_desc(0, 0, 0, 0, ids[i]), a4, 16'h0800, b4, ids[i], 1, "B's echo reply");
      key_check(icmp_desc(0, 0, 8, 0, ids[i]), b4, 16'h0800, a4, ids[i], 0, "B's echo request");
    end
    key_check(icmp_desc(1, 1, 128, 0, 16'h8000), a6, 16'h8000, b6, 16'h8000, 0,
              "A's ICMPv6 echo request");
    key_check(icmp_desc(1, 0, 129, 0, 16'h8000), a6, 16'h8000, b6, 16'h8000, 1,
              "B's ICMPv6 echo reply");
    key_check(icmp_desc(1, 0, 128, 0, 16'h8000), b6, 16'h8000, a6, 16'h8000, 0,
              "B's ICMPv6 echo request");
    key_check(icmp_desc(0, 1, 8, 1, 16'h1234), a4, 16'h0801, b4, 16'h1234, 0,
              "A's echo request of code 1");
    key_check(icmp_desc(0, 0, 0, 1, 16'h1234), a4, 16'h0801, b4, 16'h1234, 1,
              "B's echo reply of code 1");
    key_check(icmp_desc(1, 0, 129, 3, 16'h8000), a6, 16'h8003, b6, 16'h8000, 1,
              "B's ICMPv6 echo reply of code 3");
    key_check(icmp_desc(0, 1, 3, 1, 0), a4, 16'h0301, b4, 16'h0000, 0, "A's unreachable");
    key_check(icmp_desc(0, 0, 5, 0, 0), b4, 16'h0500, a4, 16'h0000, 0, "B's redirect");
    key_check(icmp_desc(1, 1, 137, 0, 0), a6, 16'h8900, b6, 16'h0000, 0, "A's ICMPv6 redirect");
    key_check(icmp_desc(1, 1, 0, 0, 16'h0077), a6, 16'h0000, b6, 16'h0000, 0,
              "A's ICMPv6 type 0");
    key_check(icmp_desc(1, 0, 0, 0, 16'h0077), b6, 16'h0000, a6, 16'h0000, 0,
              "B's ICMPv6 type 0");
    key_check(icmp_desc(0, 0, 8, 0, 16'h1234, 1), b4, 16'h0000, a4, 16'h0000, 0,
              "B's non-first ICMP fragment");
    key_check(icmp_desc(1, 0, 128, 0, 16'h1234, 1), b6, 16'h0000, a6, 16'h0000, 0,
              "B's non-first ICMPv6 fragment");
  endtask

  // The commit walk's lookup of each direction: the kept {type, code}, and
  // the identifier of an echo key or zero
  function automatic void walk_tuple_check(vfw_model model, vfw_tb_desc_t d, bit upper,
                                           bit [127:0] src_addr, bit [15:0] src_port,
                                           bit [15:0] dst_port, string what);
    vfw_tb_desc_t side;
    bit           from_upper;
    string        key = model.key_of(d, from_upper);
    if (!model.conns.exists(key)) begin
      check(0, $sformatf("%s: no connection", what));
      return;
    end
    side = model.direction_desc(model.conns[key], upper);
    check(side.src_addr == src_addr && side.src_port == src_port && side.dst_port == dst_port &&
          side.frag == FRAG_NONE,
          $sformatf("%s: source %032h.%04h, destination port %04h", what, side.src_addr,
                    side.src_port, side.dst_port));
  endfunction

  task automatic icmp_walk_tuples();
    vfw_model         model = new();
    vfw_rule          allow = new();
    vfw_tb_decision_t r;
    vfw_tb_desc_t     d;
    vfw_frame         frames[$];
    vfw_tb_desc_t     sent[$];
    bit [127:0]       a4 = 128'hffff_0a01_0101;
    bit [127:0]       b4 = 128'hffff_0a02_0202;
    bit [127:0]       b6 = 128'h2001_0db8_0000_0000_0000_0000_0000_000b;
    model.table_ready = 1;
    model.zone_cfg[0].mode = ZONE_STATEFUL;
    model.rules[0].push_back(allow);
    model.rule_slot[0].push_back(3);
    frames.push_back(icmp_frame(0, 1, 8, 1, 16'h1234));
    frames.push_back(icmp_frame(0, 0, 0, 0, 16'h4321));
    frames.push_back(icmp_frame(0, 0, 5, 1, 16'h5555));
    frames.push_back(icmp_frame(1, 0, 0, 0, 16'h0077));
    foreach (frames[i]) begin
      frames[i].first_cycle = 100 * i;
      r = model.decide(frames[i], d);
      check(r.action == ACT_FORWARD && r.source == SRC_RULE,
            $sformatf("ICMP walk tuples: frame %0d %s from %s", i, r.action.name(),
                      r.source.name()));
      sent.push_back(d);
    end
    walk_tuple_check(model, sent[0], 0, a4, 16'h0801, 16'h1234, "request of code 1, requester");
    walk_tuple_check(model, sent[0], 1, b4, 16'h0001, 16'h1234, "request of code 1, responder");
    walk_tuple_check(model, sent[1], 1, b4, 16'h0000, 16'h4321, "reply first, responder");
    walk_tuple_check(model, sent[1], 0, a4, 16'h0800, 16'h4321, "reply first, requester");
    walk_tuple_check(model, sent[2], 0, b4, 16'h0501, 16'h0000, "redirect, source");
    walk_tuple_check(model, sent[3], 0, b6, 16'h0000, 16'h0000, "ICMPv6 type 0, source");
  endtask

  // ==========================================================================
  // Model decisions
  // ==========================================================================

  task automatic model_decisions();
    vfw_model         model = new();
    vfw_traffic       gen = new();
    vfw_tb_decision_t r;
    vfw_tb_desc_t     d;
    vfw_frame         f;
    model.zone_cfg[0] = '{mode: ZONE_STATEFUL, non_ip_action: ACT_PUNT,
                          no_match_action: ACT_DROP, mirror: 1'b1};
    f = gen.non_ip(60).build(0);
    r = model.decide(f, d);
    check(r.action == ACT_PUNT && !r.mirror && r.source == SRC_NON_IP, "non-IP punt");
    f = gen.malformed(0, 0, 0).build(0);
    r = model.decide(f, d);
    check(r.action == ACT_DROP && r.reason == DROP_MALFORMED, "malformed drop");
    f = gen.too_deep(300).build(0);
    r = model.decide(f, d);
    check(r.action == ACT_DROP && r.reason == DROP_TOO_DEEP, "too deep, fail-closed");
    model.fail_open = 1;
    r = model.decide(f, d);
    check(r.action == ACT_FORWARD && r.mirror && r.source == SRC_FAIL_MODE,
          "too deep, fail-open, mirrored");
    f = gen.ip(100).build(0);
    r = model.decide(f, d);
    check(r.action == ACT_FORWARD && r.source == SRC_FAIL_MODE, "not ready, fail-open");
    model.fail_open = 0;
    r = model.decide(f, d);
    check(r.action == ACT_DROP && r.reason == DROP_NOT_READY, "not ready, fail-closed");
    model.zone_cfg[0].mode = ZONE_BYPASS;
    f = gen.malformed(0, 0, 3).build(0);
    r = model.decide(f, d);
    check(r.action == ACT_FORWARD && r.source == SRC_BYPASS && r.mirror, "bypass wins");
  endtask

  // ==========================================================================
  // Connection tracking in the model
  // ==========================================================================

  function automatic vfw_frame segment(bit from_a, byte unsigned flags, bit [31:0] seq,
                                       bit [31:0] ack, int payload = 0);
    vfw_packet pkt = new();
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = from_a ? 128'h0a000001 : 128'h0a000002;
    pkt.dst_addr  = from_a ? 128'h0a000002 : 128'h0a000001;
    pkt.src_port  = from_a ? 16'd40000 : 16'd80;
    pkt.dst_port  = from_a ? 16'd80 : 16'd40000;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.window    = 16'h4000;
    pkt.payload   = payload;
    return pkt.build(from_a ? 0 : 1);
  endfunction

  task automatic model_tracking();
    vfw_model         model = new();
    vfw_rule          allow = new();
    vfw_tb_decision_t r;
    vfw_tb_desc_t     d;
    string            steps[$];
    vfw_frame         frames[$];
    vfw_reason_e      wanted[$];
    model.table_ready = 1;
    model.zone_cfg[0].mode = ZONE_STATEFUL;
    model.rules[0].push_back(allow);
    model.rule_slot[0].push_back(7);
    frames.push_back(segment(1, 8'h10, 100, 0));      wanted.push_back(DROP_TCP_NO_CONN);
    frames.push_back(segment(1, 8'h02, 100, 0));      wanted.push_back(DROP_NONE);
    frames.push_back(segment(0, 8'h12, 500, 999));    wanted.push_back(DROP_TCP_INVALID);
    frames.push_back(segment(0, 8'h12, 500, 101));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(1, 8'h10, 101, 501));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(1, 8'h18, 101, 501, 20)); wanted.push_back(DROP_NONE);
    frames.push_back(segment(0, 8'h02, 700, 0));      wanted.push_back(DROP_TCP_INVALID);
    frames.push_back(segment(0, 8'h10, 501, 121));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(1, 8'h10, 2000000, 501)); wanted.push_back(DROP_TCP_INVALID);
    frames.push_back(segment(1, 8'h11, 121, 501));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(0, 8'h11, 501, 122));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(1, 8'h10, 122, 502));    wanted.push_back(DROP_NONE);
    frames.push_back(segment(1, 8'h04, 90000000, 0)); wanted.push_back(DROP_TCP_INVALID);
    frames.push_back(segment(1, 8'h04, 122, 0));      wanted.push_back(DROP_NONE);
    foreach (frames[i]) begin
      frames[i].first_cycle = 100 * i;
      r = model.decide(frames[i], d);
      check(r.reason == wanted[i] && (r.action == ACT_DROP) == (wanted[i] != DROP_NONE),
            $sformatf("tracking step %0d: %s %s, wanted %s", i, r.action.name(),
                      r.reason.name(), wanted[i].name()));
      if (i == 4) check(model.conns.num() == 1, "one connection after the handshake");
      if (r.action == ACT_FORWARD)
        check(r.rule_valid && r.rule == 7, $sformatf("step %0d rule %0d", i, r.rule));
    end
    begin
      vfw_conn  c;
      vfw_frame late = segment(1, 8'h10, 122, 502);
      late.first_cycle = 100000;
      r = model.decide(late, d);
      foreach (model.conns[k]) c = model.conns[k];
      check(c.state == TCP_CLOSED, $sformatf("state after RST %s", c.state.name()));
      check(r.reason == DROP_TCP_INVALID, "segment on a closed connection");

      // The originator's SYN past its edge reopens it through the ACL
      late = segment(1, 8'h02, 5000, 0);
      late.first_cycle = 100100;
      r = model.decide(late, d);
      check(r.action == ACT_FORWARD && r.source == SRC_RULE && c.state == TCP_CLOSED,
            $sformatf("reopening SYN: %s from %s", r.action.name(), r.source.name()));
      late = segment(0, 8'h12, 800, 5001);
      late.first_cycle = 100200;
      r = model.decide(late, d);
      check(c.state == TCP_SYN_SENT && r.action == ACT_FORWARD,
            $sformatf("SYN-ACK after the reopen: state %s", c.state.name()));
    end

    // Data past its own FIN is refused
    begin
      vfw_model m = new();
      vfw_frame seq_frames[$];
      bit       wanted_ok[$];
      m.table_ready = 1;
      m.zone_cfg[0].mode = ZONE_STATEFUL;
      m.rules[0].push_back(allow);
      m.rule_slot[0].push_back(0);
      seq_frames = '{segment(1, 8'h02, 100, 0), segment(0, 8'h12, 500, 101),
                     segment(1, 8'h10, 101, 501), segment(1, 8'h11, 101, 501),
                     segment(1, 8'h10, 102, 501, 5), segment(1, 8'h11, 101, 501),
                     segment(0, 8'h10, 501, 102, 5)};
      wanted_ok = '{1, 1, 1, 1, 0, 1, 1};
      foreach (seq_frames[i]) begin
        seq_frames[i].first_cycle = 200000 + 100 * i;
        r = m.decide(seq_frames[i], d);
        check((r.action == ACT_FORWARD) == wanted_ok[i],
              $sformatf("FIN step %0d: %s %s", i, r.action.name(), r.reason.name()));
      end
    end

    // A SYN that ends in error: its provisional entry serves the SYN-ACK
    // decided before its last beat, and is gone afterwards
    begin
      vfw_model m = new();
      vfw_frame syn = segment(1, 8'h02, 1000, 0, 1400);
      vfw_frame synack = segment(0, 8'h12, 7000, 2401);
      vfw_frame ack = segment(1, 8'h10, 1001, 7001);
      m.table_ready = 1;
      m.zone_cfg[0].mode = ZONE_STATEFUL;
      m.rules[0].push_back(allow);
      m.rule_slot[0].push_back(0);
      syn.error = 1;
      syn.first_cycle = 1000;
      synack.first_cycle = 1010;
      ack.first_cycle = 2000;
      r = m.decide(syn, d);
      check(r.action == ACT_FORWARD, "errored SYN decided before its last beat");
      r = m.decide(synack, d);
      check(r.action == ACT_FORWARD, "SYN-ACK against the provisional entry");
      r = m.decide(ack, d);
      check(r.reason == DROP_TCP_NO_CONN && m.conns.num() == 0,
            $sformatf("ACK after the errored SYN: %s, %0d entries", r.reason.name(),
                      m.conns.num()));
    end
  endtask

  // ==========================================================================
  // Generations: a frame in a commit window may take either
  // ==========================================================================

  task automatic model_generations();
    vfw_model         model = new();
    vfw_scoreboard    sb = new(model);
    vfw_rule          allow = new();
    vfw_rule          deny = new();
    vfw_tb_decision_t r;
    vfw_tb_desc_t     d;
    vfw_traffic       gen = new();
    vfw_packet        pkt;
    vfw_frame         f, g;
    longint           counts[SbBuckets];
    sb.quiet = 1;
    model.table_ready = 1;
    model.zone_cfg[0].mode = ZONE_STATEFUL;
    deny.action   = ACT_DROP;
    deny.dport_lo = 80;
    deny.dport_hi = 80;
    model.rules[0].push_back(allow);
    model.rule_slot[0].push_back(0);
    model.rules[1].push_back(deny);
    model.rule_slot[1].push_back(9);
    model.rules[1].push_back(allow);
    model.rule_slot[1].push_back(10);

    // Before the window: generation 0 alone
    pkt = gen.base(100);
    pkt.dst_port = 80;
    f = pkt.build(0);
    f.first_cycle = 100;
    r = model.decide(f, d);
    check(r.action == ACT_FORWARD && r.rule == 0 && model.alts.size() == 0,
          "generation 0 before the commit window");

    // Inside it: both, and the new connection left open
    model.commit_open = 1;
    pkt = gen.base(100);
    pkt.dst_port = 80;
    f = pkt.build(0);
    f.first_cycle = 200;
    sb.rx_frame(f);
    check(sb.items[0][0].decision.action == ACT_FORWARD && model.alts.size() == 1 &&
          model.alts[0].action == ACT_DROP && model.alts[0].rule == 9 &&
          model.alts[0].generation == 1 && model.open_create.num() == 1,
          "both generations inside the commit window");

    // The engine took generation 1: dropped and counted as acl_deny
    sb.final_check();
    foreach (counts[b]) counts[b] = 0;
    counts[DROP_ACL_DENY] = 1;
    sb.check_counts(0, counts);
    check(sb.errors == 0, "the other generation's drop accepted");

    // A hit after the commit: rule and generation are the walk's to change
    model.commit_open = 0;
    model.generation = 1;
    model.commits_made++;
    g = f.copy();
    g.first_cycle = 400;
    r = model.decide(g, d);
    check(r.source == SRC_CONN && r.rule == 0 && model.retag_open,
          "hit on a connection older than the commit");
    pkt = gen.base(100);
    pkt.dst_port = 80;
    f = pkt.build(0);
    f.first_cycle = 500;
    r = model.decide(f, d);
    check(r.action == ACT_DROP && r.rule == 9 && r.generation == 1 && model.alts.size() == 0,
          "generation 1 after the window");
  endtask

  // ==========================================================================
  // Scoreboard catches a wrong frame
  // ==========================================================================

  task automatic scoreboard_checks();
    vfw_model      model = new();
    vfw_scoreboard sb = new(model);
    vfw_traffic    gen = new();
    vfw_frame      f, g;
    sb.name = "selftest scoreboard";
    sb.quiet = 1;
    model.zone_cfg[0].mode = ZONE_BYPASS;
    f = gen.ip(200).build(0);
    f.first_cycle = 10;
    sb.rx_frame(f);
    g = f.copy();
    g.first_cycle = 40;
    sb.tx_frame(1, g);
    check(sb.errors == 0 && sb.latency_max[0] == 30, "matching frame");
    f = gen.ip(200).build(0);
    sb.rx_frame(f);
    g = f.copy();
    g.bytes[100] ^= 8'h01;
    $display("SELFTEST: a scoreboard error is expected next");
    sb.tx_frame(1, g);
    check(sb.errors == 1, "a changed byte is caught");

    // A drop the specification leaves open, resolved by the counters
    begin
      vfw_scoreboard    open_sb = new(model);
      vfw_tb_decision_t deny = '{action: ACT_DROP, mirror: 0, reason: DROP_ACL_DENY,
                                 source: SRC_DEFAULT, zone: 0, rule_valid: 0, rule: 0,
                                 generation: 0};
      longint           counts[SbBuckets];
      open_sb.quiet = 1;
      f = gen.ip(100).build(0);
      f.first_cycle = 5000;
      open_sb.rx_frame(f);
      open_sb.allow_outcome(f, deny);
      open_sb.final_check();
      foreach (counts[b]) counts[b] = 0;
      counts[DROP_ACL_DENY] = 1;
      open_sb.check_counts(0, counts);
      check(open_sb.errors == 0, "an open drop counted once");
      counts[DROP_ACL_DENY] = 0;
      open_sb.check_counts(0, counts);
      check(open_sb.errors == 1, "an open drop counted nowhere is caught");
    end

    // Host metadata of a punt
    begin
      vfw_scoreboard punt_sb = new(model);
      longint        words[$];
      punt_sb.quiet = 1;
      model.zone_cfg[0] = '{mode: ZONE_STATEFUL, non_ip_action: ACT_PUNT,
                            no_match_action: ACT_DROP, mirror: 1'b0};
      f = gen.non_ip(200).build(1);
      f.first_cycle = 6000;
      punt_sb.rx_frame(f);
      words = '{0, 0, 0, 0, 0, 0, 0};
      g = f.copy();
      punt_sb.host_frame(g, {10'h0, 1'b0, 1'b0, 10'h0, 3'(SRC_NON_IP), 4'd0, 1'b0, 1'b1, 1'b0},
                         words);
      check(punt_sb.errors == 0, "punt with its metadata");
      punt_sb.rx_frame(f);
      punt_sb.host_frame(g, {10'h0, 1'b0, 1'b0, 10'h0, 3'(SRC_NON_IP), 4'd0, 1'b1, 1'b1, 1'b0},
                         words);
      check(punt_sb.errors == 1, "a punt marked as a mirror copy is caught");
    end
  endtask

  // ==========================================================================
  // MAC pacing
  // ==========================================================================

  vfw_rx_driver   driver;
  vfw_stream_sink catcher;
  vfw_stream_sink paced;

  task automatic pacing();
    int lengths[4] = '{60, 125, 1514, 9212};
    check(vfw_wire_millicycles(60) == 3864, "wire time of a 64-byte frame");
    driver  = new(drive, cif, 0);
    catcher = new(loop, cif, SINK_HOST, 0);
    paced   = new(source, cif, SINK_TX, 0);
    fork
      driver.run();
      catcher.run();
      paced.run();
      always_ready_source();
    join_none
    foreach (lengths[k]) begin
      int     count = (lengths[k] > 2000) ? 40 : 400;
      longint start;
      real    expected;
      real    measured;
      vfw_traffic gen = new();
      while (!driver.idle()) @(posedge clk);
      repeat (20) @(posedge clk);
      driver.reset_pacing();
      for (int i = 0; i < count; i++) begin
        vfw_packet pkt = gen.base(lengths[k]);
        driver.push(pkt.build(0));
      end
      while (driver.sent == 0) @(posedge clk);
      start = driver.first_cycle;
      while (!driver.idle()) @(posedge clk);
      expected = real'(count) * real'(vfw_wire_millicycles(lengths[k])) / 1000.0;
      measured = real'(driver.last_cycle - start + 1);
      $display("SELFTEST: %0d frames of %0d bytes, %0.1f cycles, line rate needs %0.1f", count,
               lengths[k], measured, expected);
      check(measured <= expected + 1.0, "driver slower than line rate");
      check(measured >= expected - real'(vfw_wire_millicycles(lengths[k])) / 1000.0 -
            1.0, "driver faster than line rate");
      driver.sent = 0;
    end
    repeat (4) @(posedge clk);
    check(catcher.frames == 1240, $sformatf("sink counted %0d frames", catcher.frames));
  endtask

  // Frames of 60 bytes offered back to back to the paced TX sink
  task automatic always_ready_source();
    int beat = 0;
    source.tvalid <= 1'b0;
    forever begin
      @(posedge clk);
      if (source.tvalid && source.tready) beat = (beat + 1) % 2;
      source.tvalid <= 1'b1;
      source.tdata  <= '0;
      source.tkeep  <= (beat == 1) ? 32'h0fff_ffff : '1;
      source.tlast  <= (beat == 1);
      source.tuser  <= '0;
    end
  endtask

  initial begin
    longint start_frames, start_cycle;
    cif.rst_n = 1'b1;
    builder_bytes();
    parse_recipes();
    icmp_keys();
    icmp_walk_tuples();
    model_decisions();
    model_tracking();
    model_generations();
    scoreboard_checks();
    pacing();
    start_frames = paced.frames;
    start_cycle  = cif.cycle;
    repeat (3864) @(posedge clk);
    $display("SELFTEST: paced TX sink took %0d frames of 60 bytes in 3864 cycles",
             paced.frames - start_frames);
    check(paced.frames - start_frames inside {[999:1001]}, "TX sink pacing");
    if (errors == 0) begin
      $display("PASS: top_selftest");
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "selftest: %0d errors", errors);
    end
    $finish;
  end
endmodule
