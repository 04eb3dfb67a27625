// ============================================================================
// vfw_parser_directed.svh : directed frames with hand-computed results
// ============================================================================

// Hand-computed fields of a directed case, -1 where a field is not given
typedef struct {
  int     status;
  int     zone;
  int     protocol;
  int     frag;
  int     l4_valid;
  int     src_port;
  int     dst_port;
  int     payload;
  int     wscale_valid;
  int     wscale;
  int     ipv6;
  int     outer_vid;
  int     inner_vid;
  longint seq;
  longint ack;
  int     flags;
  int     window;
  int     ext;
  bit     check_addr;
  bit [127:0] src_addr;
  bit [127:0] dst_addr;
} vfw_hand_t;

class vfw_parser_directed;

  vfw_bytes_t    frames[$];
  string         names[$];
  vfw_hand_t     hands[$];
  vfw_zone_map_t zone_map;

  function new();
    zone_map = '0;
    set_entry(0, 1'b1, 12'h010, 4'd1);
    set_entry(1, 1'b0, 12'h020, 4'd2);
    set_entry(2, 1'b1, 12'h030, 4'd3);
    set_entry(3, 1'b1, 12'h030, 4'd4);
    set_entry(4, 1'b1, 12'h040, 4'd5);
    set_entry(5, 1'b1, 12'h020, 4'd6);
    zone_map.untagged_zone = 4'd7;
    zone_map.default_zone  = 4'd9;
    build_cases();
  endfunction

  function void set_entry(int index, bit valid, bit [11:0] vid, bit [3:0] zone);
    zone_map.entries[index].valid = valid;
    zone_map.entries[index].vid   = vid;
    zone_map.entries[index].zone  = zone;
  endfunction

  static function vfw_hand_t blank();
    vfw_hand_t h;
    h.status = -1; h.zone = -1; h.protocol = -1; h.frag = -1; h.l4_valid = -1;
    h.src_port = -1; h.dst_port = -1; h.payload = -1; h.wscale_valid = -1;
    h.wscale = -1; h.ipv6 = -1; h.outer_vid = -1; h.inner_vid = -1;
    h.seq = -1; h.ack = -1; h.flags = -1; h.window = -1; h.ext = -1;
    h.check_addr = 1'b0; h.src_addr = '0; h.dst_addr = '0;
    return h;
  endfunction

  // OK result of an L4 header that was parsed
  static function vfw_hand_t ok(int zone, int protocol, int src_port, int dst_port, int payload,
                                int frag = 0, int ipv6 = 0);
    vfw_hand_t h;
    h = blank();
    h.status = PARSE_OK; h.zone = zone; h.protocol = protocol; h.frag = frag;
    h.l4_valid = 1; h.src_port = src_port; h.dst_port = dst_port; h.payload = payload;
    h.ipv6 = ipv6; h.wscale_valid = 0;
    return h;
  endfunction

  // OK result without L4 fields
  static function vfw_hand_t no_l4(int zone, int protocol, int payload, int frag, int ipv6);
    vfw_hand_t h;
    h = ok(zone, protocol, 0, 0, payload, frag, ipv6);
    h.l4_valid = 0;
    return h;
  endfunction

  static function vfw_hand_t status_only(vfw_parse_status_e status, int zone, int ipv6);
    vfw_hand_t h;
    h = blank();
    h.status = status; h.zone = zone; h.ipv6 = ipv6;
    return h;
  endfunction

  function void add(string name, vfw_frame_builder b, vfw_hand_t h);
    frames.push_back(b.build());
    names.push_back(name);
    hands.push_back(h);
  endfunction

  // ==========================================================================
  // Model against the hand results
  // ==========================================================================

  static function string check_field(string name, longint want, longint got);
    if (want < 0 || want == got) return "";
    return $sformatf(" %s expected %0h model %0h;", name, want, got);
  endfunction

  static function string check(vfw_hand_t h, vfw_expect_t e);
    string text;
    text = "";
    text = {text, check_field("status", h.status, e.desc.status)};
    text = {text, check_field("zone", h.zone, e.desc.zone)};
    text = {text, check_field("protocol", h.protocol, e.desc.protocol)};
    text = {text, check_field("frag", h.frag, e.desc.frag)};
    text = {text, check_field("l4_valid", h.l4_valid, e.desc.l4_valid)};
    text = {text, check_field("src_port", h.src_port, e.desc.src_port)};
    text = {text, check_field("dst_port", h.dst_port, e.desc.dst_port)};
    text = {text, check_field("payload_len", h.payload, e.desc.payload_len)};
    text = {text, check_field("wscale_valid", h.wscale_valid, e.desc.wscale_valid)};
    text = {text, check_field("wscale", h.wscale, e.desc.wscale)};
    text = {text, check_field("ipv6", h.ipv6, e.desc.ipv6)};
    text = {text, check_field("seq", h.seq, e.desc.seq)};
    text = {text, check_field("ack", h.ack, e.desc.ack)};
    text = {text, check_field("tcp_flags", h.flags, e.desc.tcp_flags)};
    text = {text, check_field("window", h.window, e.desc.window)};
    text = {text, check_field("ext", h.ext, e.ext_count)};
    if (h.outer_vid >= 0 && (!e.desc.vlan_outer.valid || e.desc.vlan_outer.vid != h.outer_vid))
      text = {text, $sformatf(" outer vlan expected %0h;", h.outer_vid)};
    if (h.inner_vid >= 0 && (!e.desc.vlan_inner.valid || e.desc.vlan_inner.vid != h.inner_vid))
      text = {text, $sformatf(" inner vlan expected %0h;", h.inner_vid)};
    if (h.check_addr && (e.desc.src_addr != h.src_addr || e.desc.dst_addr != h.dst_addr))
      text = {text, $sformatf(" addresses expected %h %h model %h %h;", h.src_addr, h.dst_addr,
                              e.desc.src_addr, e.desc.dst_addr)};
    return text;
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  function void build_cases();
    vfw_frame_builder b;
    vfw_hand_t        h;

    // L2 and zone
    b = new();
    h = ok(7, 17, 40000, 53, 16);
    h.check_addr = 1'b1;
    h.src_addr = {80'h0, 16'hFFFF, 32'h0a01_0203};
    h.dst_addr = {80'h0, 16'hFFFF, 32'hc0a8_0105};
    add("ipv4 udp untagged", b, h);

    b = new(); b.tags = 1; b.set_tag(0, TagC, 12'h010);
    h = ok(1, 17, 40000, 53, 16); h.outer_vid = 12'h010;
    add("c-tag vid 0x010 maps to entry 0", b, h);

    b = new(); b.tags = 1; b.set_tag(0, TagS, 12'h030, 4'hA);
    h = ok(3, 17, 40000, 53, 16); h.outer_vid = 12'h030;
    add("s-tag vid 0x030 takes the lower of two entries", b, h);

    b = new(); b.tags = 1; b.set_tag(0, TagC, 12'h020);
    h = ok(6, 17, 40000, 53, 16); h.outer_vid = 12'h020;
    add("vid 0x020 skips the invalid entry", b, h);

    b = new(); b.tags = 1; b.set_tag(0, TagC, 12'h7ff, 4'hF);
    h = ok(9, 17, 40000, 53, 16); h.outer_vid = 12'h7ff;
    add("unmapped vid takes the default zone", b, h);

    b = new(); b.tags = 1; b.set_tag(0, TagC, 12'h000);
    h = ok(9, 17, 40000, 53, 16); h.outer_vid = 0;
    add("vid 0 matches no invalid entry", b, h);

    b = new(); b.tags = 2; b.set_tag(0, TagS, 12'h040); b.set_tag(1, TagC, 12'h010);
    h = ok(5, 17, 40000, 53, 16); h.outer_vid = 12'h040; h.inner_vid = 12'h010;
    add("two tags, zone from the outer vid", b, h);

    b = new(); b.tags = 2; b.set_tag(0, TagC, 12'h7fe); b.set_tag(1, TagS, 12'h030);
    h = ok(9, 17, 40000, 53, 16); h.outer_vid = 12'h7fe; h.inner_vid = 12'h030;
    add("two tags, inner vid mapped but outer not", b, h);

    b = new(); b.tags = 3; b.set_tag(0, TagC, 12'h010); b.set_tag(1, TagC, 12'h020);
    b.set_tag(2, TagS, 12'h030);
    h = status_only(PARSE_NON_IP, 1, 0); h.outer_vid = 12'h010; h.inner_vid = 12'h020;
    add("third tag makes the frame non-IP", b, h);

    b = new(); b.ethertype = EthArp; b.payload_bytes = 28;
    add("arp", b, status_only(PARSE_NON_IP, 7, 0));

    b = new(); b.tags = 1; b.set_tag(0, TagC, 12'h030); b.ethertype = 16'h88CC;
    h = status_only(PARSE_NON_IP, 3, 0); h.outer_vid = 12'h030;
    add("tagged lldp", b, h);

    // IPv4 header checks
    b = new(); b.version = 4'd6;
    add("ipv4 version 6", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.ihl = 4;
    add("ipv4 ihl 4", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.ihl = 6; b.length_forced = 1'b1; b.length_value = 20;
    add("ipv4 total length below ihl*4", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.payload_bytes = 18; b.length_delta = 1;
    add("ipv4 total length one past a 60-byte frame", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.payload_bytes = 18;
    add("ipv4 total length ends at the frame end", b, ok(7, 17, 40000, 53, 18));

    b = new(); b.payload_bytes = 158; b.length_delta = 1000;
    add("long frame, total length past its end", b, ok(7, 17, 40000, 53, 1158));

    b = new(); b.payload_bytes = 86; b.length_delta = 1;
    add("128-byte frame, total length one past", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.payload_bytes = 86;
    add("128-byte frame, total length fits", b, ok(7, 17, 40000, 53, 86));

    b = new(); b.payload_bytes = 87; b.length_delta = 50;
    add("129-byte frame, total length past its end", b, ok(7, 17, 40000, 53, 137));

    b = new(); b.ihl = 15;
    add("ipv4 ihl 15", b, ok(7, 17, 40000, 53, 16));

    b = new(); b.bad_checksum = 1'b1; b.tos = 8'hff; b.ttl = 8'd0;
    add("ipv4 bad header checksum", b, ok(7, 17, 40000, 53, 16));

    b = new(); b.reserved_flag = 1'b1; b.dont_frag = 1'b1;
    add("ipv4 reserved flag bit", b, ok(7, 17, 40000, 53, 16, FRAG_NONE));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tos = 8'hff; b.flow_label = 20'hfffff;
    add("ipv6 traffic class and flow label all ones", b, ok(7, 17, 40000, 53, 16, FRAG_NONE, 1));

    b = new(); b.ihl = 7; b.tags = 2; b.set_tag(0, TagS, 12'h040); b.set_tag(1, TagC, 12'h001);
    b.protocol = ProtoTcp; b.tcp_flags = 8'h18; b.payload_bytes = 10;
    h = ok(5, 6, 40000, 53, 10);
    h.seq = 32'h1234_5678; h.ack = 32'h9abc_def0; h.flags = 8'h18; h.window = 16'hfaf0;
    add("ipv4 tcp fields behind options", b, h);

    // IPv4 fragments
    b = new(); b.protocol = ProtoTcp; b.frag_offset = 13'd100; b.l4_cut = 4;
    add("ipv4 non-first fragment", b, no_l4(7, 6, 4, FRAG_NONFIRST, 0));

    b = new(); b.protocol = ProtoTcp; b.frag_offset = 13'd1; b.more_frags = 1'b1; b.l4_cut = 0;
    b.payload_bytes = 0;
    add("ipv4 middle fragment, no payload", b, no_l4(7, 6, 0, FRAG_NONFIRST, 0));

    b = new(); b.more_frags = 1'b1;
    add("ipv4 first fragment", b, ok(7, 17, 40000, 53, 16, FRAG_FIRST));

    b = new(); b.dont_frag = 1'b1;
    add("ipv4 don't fragment", b, ok(7, 17, 40000, 53, 16, FRAG_NONE));

    b = new(); b.more_frags = 1'b1; b.protocol = ProtoTcp; b.l4_cut = 12;
    add("ipv4 first fragment too short for tcp", b, status_only(PARSE_MALFORMED, 7, 0));

    // ICMP and other protocols
    b = new(); b.protocol = ProtoIcmp; b.icmp_type = 8'd8;
    add("icmp echo request", b, ok(7, 1, 16'h0800, 16'h4242, 16));

    b = new(); b.protocol = ProtoIcmp; b.icmp_type = 8'd0;
    add("icmp echo reply", b, ok(7, 1, 16'h0000, 16'h4242, 16));

    b = new(); b.protocol = ProtoIcmp; b.icmp_type = 8'd3; b.icmp_code = 8'd1;
    add("icmp unreachable", b, ok(7, 1, 16'h0301, 0, 16));

    b = new(); b.protocol = 8'd47;
    add("gre", b, no_l4(7, 47, 16, FRAG_NONE, 0));

    b = new(); b.protocol = 8'd47; b.payload_bytes = 0;
    add("gre with no payload", b, no_l4(7, 47, 0, FRAG_NONE, 0));

    b = new(); b.l4_cut = 4;
    add("udp with 4 bytes of ip payload", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.protocol = ProtoIcmp; b.l4_cut = 7;
    add("icmp with 7 bytes of ip payload", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.l4_cut = 8; b.payload_bytes = 0;
    add("udp with no payload", b, ok(7, 17, 40000, 53, 0));

    // TCP
    b = new(); b.protocol = ProtoTcp; b.l4_cut = 19;
    add("tcp with 19 bytes of ip payload", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.protocol = ProtoTcp; b.data_offset = 4;
    add("tcp data offset 4", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.protocol = ProtoTcp; b.data_offset = 15; b.l4_cut = 56;
    add("tcp data offset past the ip payload", b, status_only(PARSE_MALFORMED, 7, 0));

    b = new(); b.protocol = ProtoTcp; b.data_offset = 15; b.l4_cut = 60; b.payload_bytes = 0;
    b.tcp_flags = 8'h10;
    add("tcp data offset 15, no payload", b, ok(7, 6, 40000, 53, 0));

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd1, 8'd1, 8'd1, 8'd3, 8'd3, 8'd7, 8'd0, 8'd0};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 1; h.wscale = 7; h.flags = 8'h02;
    add("syn, window scale among nops", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h12; b.payload_bytes = 0;
    b.tcp_options = '{8'd3, 8'd3, 8'd15, 8'd0};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 1; h.wscale = 14;
    add("syn-ack, window scale 15 reported as 14", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h10; b.payload_bytes = 0;
    b.tcp_options = '{8'd1, 8'd3, 8'd3, 8'd7};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 0; h.wscale = 0;
    add("window scale without syn", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd0, 8'd3, 8'd3, 8'd7};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 0;
    add("window scale after end of list", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd3, 8'd3, 8'd5};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 1; h.wscale = 5;
    add("window scale as the tenth option", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd1, 8'd3, 8'd3,
                      8'd5, 8'd0, 8'd0, 8'd0};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 0;
    add("window scale as the eleventh option", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd30, 8'd1, 8'd3, 8'd3, 8'd5, 8'd0, 8'd0, 8'd0};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 0;
    add("option length 1 ends the walk", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd2, 8'd4, 8'h05, 8'hb4, 8'd1, 8'd3, 8'd3, 8'd9};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 1; h.wscale = 9;
    add("mss, nop, window scale", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd3, 8'd4, 8'd9, 8'd1};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 0;
    add("kind 3 with length 4 is not window scale", b, h);

    // Window scale at the depth: options from byte 102, wscale at 125..127
    b = new(); b.tags = 2; b.set_tag(0, TagS, 12'h040); b.set_tag(1, TagC, 12'h001);
    b.ihl = 15; b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 100;
    b.tcp_options = '{8'd8, 8'd10, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8,
                      8'd30, 8'd13, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0,
                      8'd0, 8'd3, 8'd3, 8'd6, 8'd0, 8'd0};
    h = ok(5, 6, 40000, 53, 100); h.wscale_valid = 1; h.wscale = 6;
    add("window scale in bytes 125 to 127", b, h);

    b = new(); b.tags = 2; b.set_tag(0, TagS, 12'h040); b.set_tag(1, TagC, 12'h001);
    b.ihl = 15; b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 100;
    b.tcp_options = '{8'd8, 8'd10, 8'd1, 8'd2, 8'd3, 8'd4, 8'd5, 8'd6, 8'd7, 8'd8,
                      8'd30, 8'd14, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0,
                      8'd0, 8'd0, 8'd3, 8'd3, 8'd6, 8'd0};
    h = ok(5, 6, 40000, 53, 100); h.wscale_valid = 0;
    add("window scale in bytes 126 to 128", b, h);

    // IPv6
    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoTcp; b.payload_bytes = 20;
    h = ok(7, 6, 40000, 53, 20, FRAG_NONE, 1);
    h.check_addr = 1'b1; h.src_addr = b.src_addr; h.dst_addr = b.dst_addr;
    add("ipv6 tcp", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 4;
    add("ipv6 version 4", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.length_forced = 1'b1; b.length_value = 0;
    add("ipv6 payload length 0", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.payload_bytes = 18; b.length_delta = 1;
    add("ipv6 payload length one past an 80-byte frame", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.payload_bytes = 18;
    add("ipv6 payload length ends at the frame end", b, ok(7, 17, 40000, 53, 18, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.payload_bytes = 238; b.length_delta = 100;
    add("long ipv6 frame, payload length past its end", b, ok(7, 17, 40000, 53, 338, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 2; b.set_tag(0, TagC, 12'h010);
    b.set_tag(1, TagC, 12'h011); b.protocol = 8'd59; b.payload_bytes = 0;
    b.length_forced = 1'b1; b.length_value = 1; b.frame_cut = 60;
    h = status_only(PARSE_MALFORMED, 1, 1); h.outer_vid = 12'h010; h.inner_vid = 12'h011;
    add("60-byte frame cuts the ipv6 header", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtHopByHop, 0);
    h = ok(7, 17, 40000, 53, 16, FRAG_NONE, 1); h.ext = 1;
    add("hop-by-hop, udp", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 0);
    b.add_ext(ExtHopByHop, 0);
    add("routing, hop-by-hop", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtHopByHop, 0);
    b.add_ext(ExtHopByHop, 0);
    add("hop-by-hop twice", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 1);
    b.add_ext(ExtDestOpts, 0); b.add_ext(ExtRouting, 2); b.protocol = ProtoTcp;
    b.payload_bytes = 5;
    h = ok(7, 6, 40000, 53, 5, FRAG_NONE, 1); h.ext = 3;
    add("routing, destination options, routing, tcp", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtDestOpts, 0);
    b.add_ext(ExtDestOpts, 1); b.add_ext(ExtRouting, 0); b.add_ext(ExtDestOpts, 0);
    h = ok(7, 17, 40000, 53, 16, FRAG_NONE, 1); h.ext = 4;
    add("four extension headers, udp", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_fragment(13'd10, 1'b0); b.l4_cut = 3;
    add("ipv6 non-first fragment", b, no_l4(7, 17, 3, FRAG_NONFIRST, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_fragment(13'd0, 1'b1);
    h = ok(7, 17, 40000, 53, 16, FRAG_FIRST, 1); h.ext = 1;
    add("ipv6 first fragment", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_fragment(13'd0, 1'b0);
    add("ipv6 atomic fragment", b, ok(7, 17, 40000, 53, 16, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtHopByHop, 1);
    b.add_ext(ExtDestOpts, 0); b.add_fragment(13'd5, 1'b1); b.protocol = ProtoTcp; b.l4_cut = 10;
    add("hop-by-hop, destination options, non-first fragment", b,
        no_l4(7, 6, 10, FRAG_NONFIRST, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_fragment(13'd0, 1'b1);
    b.add_ext(ExtDestOpts, 0); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 1;
    b.tcp_options = '{8'd1, 8'd3, 8'd3, 8'd2};
    h = ok(7, 6, 40000, 53, 1, FRAG_FIRST, 1); h.wscale_valid = 1; h.wscale = 2;
    add("first fragment, destination options, tcp syn", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtDestOpts, 1); b.l4_cut = 0;
    b.length_delta = -8;
    add("extension header past the payload length", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 0);
    b.protocol = ProtoUdp; b.l4_cut = 0;
    add("chain fills the payload, no room for udp", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoIcmpV6; b.icmp_type = 8'd128;
    add("icmpv6 echo request", b, ok(7, 58, 16'h8000, 16'h4242, 16, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoIcmpV6; b.icmp_type = 8'd129;
    add("icmpv6 echo reply", b, ok(7, 58, 16'h8100, 16'h4242, 16, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoIcmpV6; b.icmp_type = 8'd1;
    b.icmp_code = 8'd4;
    add("icmpv6 unreachable", b, ok(7, 58, 16'h0104, 0, 16, FRAG_NONE, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoIcmpV6; b.l4_cut = 4;
    add("icmpv6 with 4 bytes of payload", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = 8'd59; b.payload_bytes = 10;
    b.add_ext(ExtDestOpts, 0);
    add("ipv6 no next header", b, no_l4(7, 59, 10, FRAG_NONE, 1));

    // IPv6 chains at the depth
    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 9); b.payload_bytes = 200;
    add("routing header ends at byte 134 of a long frame", b, status_only(PARSE_TOO_DEEP, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 9);
    b.protocol = ProtoTcp; b.length_forced = 1'b1; b.length_value = 90; b.frame_min = 200;
    add("routing header past the depth, ip length short of tcp", b,
        status_only(PARSE_TOO_DEEP, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 9);
    b.length_forced = 1'b1; b.length_value = 74; b.frame_cut = 128;
    add("routing header past a 128-byte frame", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 7); b.payload_bytes = 100;
    h = ok(7, 17, 40000, 53, 100, FRAG_NONE, 1); h.ext = 1;
    add("udp ends at byte 126", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8); b.payload_bytes = 100;
    add("udp ends at byte 134", b, status_only(PARSE_TOO_DEEP, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 7); b.frame_min = 128;
    b.payload_bytes = 0; b.length_forced = 1'b1; b.length_value = 72;
    h = ok(7, 17, 40000, 53, 0, FRAG_NONE, 1);
    add("udp ends at byte 126 of a 128-byte frame", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 1; b.set_tag(0, TagC, 12'h030);
    b.add_ext(ExtRouting, 5); b.protocol = ProtoTcp; b.payload_bytes = 50;
    h = ok(3, 6, 40000, 53, 50, FRAG_NONE, 1);
    add("tcp ends at byte 126", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 1; b.set_tag(0, TagC, 12'h030);
    b.add_ext(ExtRouting, 6); b.protocol = ProtoTcp; b.payload_bytes = 50;
    add("tcp ends at byte 134", b, status_only(PARSE_TOO_DEEP, 3, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 2; b.set_tag(0, TagC, 12'h040);
    b.set_tag(1, TagC, 12'h040); b.add_ext(ExtRouting, 7); b.add_fragment(13'd0, 1'b1);
    b.payload_bytes = 100;
    add("fragment header at bytes 126 to 133", b, status_only(PARSE_TOO_DEEP, 5, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 2; b.set_tag(0, TagC, 12'h040);
    b.set_tag(1, TagC, 12'h040); b.add_ext(ExtRouting, 6); b.add_fragment(13'd9, 1'b0);
    b.payload_bytes = 100;
    add("non-first fragment header at bytes 118 to 125", b, no_l4(5, 17, 108, FRAG_NONFIRST, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtDestOpts, 0);
    b.add_ext(ExtDestOpts, 0); b.add_ext(ExtDestOpts, 0); b.add_ext(ExtDestOpts, 0);
    b.add_ext(ExtDestOpts, 0); b.add_ext(ExtDestOpts, 0); b.add_ext(ExtDestOpts, 0);
    b.add_ext(ExtDestOpts, 0); b.protocol = 8'd59; b.payload_bytes = 30;
    h = no_l4(7, 59, 30, FRAG_NONE, 1); h.ext = 8;
    add("eight destination options headers end at byte 118", b, h);

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtDestOpts, 8);
    b.protocol = 8'd59; b.payload_bytes = 30;
    add("chain ends at byte 126, next header out of sight", b, no_l4(7, 59, 30, FRAG_NONE, 1));

    // Next chain header at the end of a known-length frame
    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8);
    b.add_ext(ExtDestOpts, 0); b.length_forced = 1'b1; b.length_value = 73; b.frame_cut = 127;
    add("chain header at byte 126, length byte past a 127-byte frame", b,
        status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8);
    b.add_ext(ExtDestOpts, 0); b.length_forced = 1'b1; b.length_value = 74; b.frame_cut = 128;
    add("chain header at byte 126 of a 128-byte frame", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8);
    b.add_ext(ExtDestOpts, 0); b.length_forced = 1'b1; b.length_value = 72; b.frame_cut = 126;
    add("chain header starts at the end of a 126-byte frame", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8);
    b.add_ext(ExtDestOpts, 0); b.length_forced = 1'b1; b.length_value = 72; b.payload_bytes = 100;
    add("long frame, chain header starts where the payload length ends", b,
        status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_ext(ExtRouting, 8);
    b.add_fragment(13'd0, 1'b1); b.length_forced = 1'b1; b.length_value = 74; b.frame_cut = 128;
    add("fragment header at byte 126 of a 128-byte frame", b, status_only(PARSE_MALFORMED, 7, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 1; b.set_tag(0, TagC, 12'h010);
    b.add_ext(ExtRouting, 7); b.add_ext(ExtDestOpts, 0); b.length_forced = 1'b1;
    b.length_value = 64; b.frame_cut = 122;
    h = status_only(PARSE_MALFORMED, 1, 1); h.outer_vid = 12'h010;
    add("tagged, chain header starts at the end of a 122-byte frame", b, h);

    // Cases the rules leave open; the scoreboard takes either reading
    b = new(); b.ethertype = EthIpv6; b.version = 6; b.tags = 1; b.set_tag(0, TagC, 12'h030);
    b.add_ext(ExtRouting, 6); b.protocol = ProtoTcp; b.data_offset = 4; b.payload_bytes = 50;
    add("tcp data offset 4 in a header cut by the depth", b, status_only(PARSE_TOO_DEEP, 3, 1));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.add_fragment(13'd0, 1'b1);
    b.add_fragment(13'd0, 1'b0);
    h = ok(7, 17, 40000, 53, 16, FRAG_FIRST, 1); h.ext = 2;
    add("first fragment header, then an atomic one", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 0;
    b.tcp_options = '{8'd3, 8'd3, 8'd4, 8'd3, 8'd3, 8'd9, 8'd0, 8'd0};
    h = ok(7, 6, 40000, 53, 0); h.wscale_valid = 1; h.wscale = 4;
    add("two window scale options", b, h);

    b = new(); b.protocol = ProtoTcp; b.tcp_flags = 8'h02; b.payload_bytes = 4;
    b.tcp_options = '{8'd1, 8'd1, 8'd3, 8'd3};
    h = ok(7, 6, 40000, 53, 4); h.wscale_valid = -1;
    add("window scale shift byte past the options", b, h);

    b = new(); b.payload_bytes = 158; b.length_delta = 40000;
    add("long frame, payload length over 14 bits", b, ok(7, 17, 40000, 53, 40158 % 16384));

    b = new(); b.protocol = ProtoIcmpV6; b.icmp_type = 8'd128;
    add("icmpv6 echo request over ipv4", b, ok(7, 58, 16'h8000, 16'h4242, 16));

    b = new(); b.ethertype = EthIpv6; b.version = 6; b.protocol = ProtoIcmp; b.icmp_type = 8'd8;
    add("icmp echo request over ipv6", b, ok(7, 1, 16'h0800, 16'h4242, 16, FRAG_NONE, 1));
  endfunction

endclass
