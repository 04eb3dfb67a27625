// ============================================================================
// tb_parser_smoke.sv : directed parser frames with hand-computed descriptors
// ============================================================================

module tb_parser_smoke;
  import vfw_pkg::*;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    string     name;
    bytes_t    frame;
    int        gap;
    vfw_desc_t expected;
  } case_t;

  // ==========================================================================
  // Clock, reset, design
  // ==========================================================================

  localparam int unsigned MaxLatency = 16;
  localparam int unsigned WatchdogCycles = 20000;

  logic          clk;
  logic          rst_n;
  logic          rx_valid;
  logic          rx_sof;
  vfw_beat_t     rx_beat;
  vfw_handle_t   rx_handle;
  vfw_zone_map_t zone_map;
  logic          desc_valid;
  vfw_desc_t     desc;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  vfw_parser #(
      .CFG   (VfwCfgFull),
      .PORT  (1'b1),
      .desc_t(vfw_desc_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_valid  (rx_valid),
      .rx_sof    (rx_sof),
      .rx_beat   (rx_beat),
      .rx_handle (rx_handle),
      .zone_map  (zone_map),
      .desc_valid(desc_valid),
      .desc      (desc)
  );

  // ==========================================================================
  // Frame building
  // ==========================================================================

  function automatic void put8(ref bytes_t q, input int value);
    q.push_back(8'(value));
  endfunction

  function automatic void put16(ref bytes_t q, input int value);
    q.push_back(8'(value >> 8));
    q.push_back(8'(value));
  endfunction

  function automatic void put32(ref bytes_t q, input logic [31:0] value);
    put16(q, int'(value[31:16]));
    put16(q, int'(value[15:0]));
  endfunction

  function automatic void fill(ref bytes_t q, input int count, input int value);
    for (int i = 0; i < count; i++) put8(q, value);
  endfunction

  function automatic void macs(ref bytes_t q);
    put32(q, 32'h0200_0000);
    put16(q, 16'h0001);
    put32(q, 32'h0200_0000);
    put16(q, 16'h0002);
  endfunction

  // IPv4 header without options, checksum left at zero
  function automatic void ipv4(ref bytes_t q, input int total, input int fragment,
                               input int protocol);
    put8(q, 8'h45);
    put8(q, 0);
    put16(q, total);
    put16(q, 16'h1111);
    put16(q, fragment);
    put8(q, 64);
    put8(q, protocol);
    put16(q, 0);
    put32(q, 32'h0A00_0001);
    put32(q, 32'h0A00_0002);
  endfunction

  // IPv6 fixed header, 2001:db8::1 to 2001:db8::2
  function automatic void ipv6(ref bytes_t q, input int payload, input int next_header);
    put32(q, 32'h6000_0000);
    put16(q, payload);
    put8(q, next_header);
    put8(q, 64);
    put32(q, 32'h2001_0DB8);
    fill(q, 11, 0);
    put8(q, 1);
    put32(q, 32'h2001_0DB8);
    fill(q, 11, 0);
    put8(q, 2);
  endfunction

  function automatic void tcp(ref bytes_t q, input int src, input int dst, input logic [31:0] seq,
                              input logic [31:0] ack, input int data_offset, input int flags,
                              input int window);
    put16(q, src);
    put16(q, dst);
    put32(q, seq);
    put32(q, ack);
    put8(q, data_offset << 4);
    put8(q, flags);
    put16(q, window);
    put32(q, 0);
  endfunction

  function automatic void pad_to(ref bytes_t q, input int length);
    while (q.size() < length) put8(q, 8'hA5);
  endfunction

  // ==========================================================================
  // Expected descriptors
  // ==========================================================================

  localparam logic [AddrBits-1:0] Ipv4Src = {80'd0, 16'hFFFF, 32'h0A00_0001};
  localparam logic [AddrBits-1:0] Ipv4Dst = {80'd0, 16'hFFFF, 32'h0A00_0002};
  localparam logic [AddrBits-1:0] Ipv6Src = 128'h2001_0DB8_0000_0000_0000_0000_0000_0001;
  localparam logic [AddrBits-1:0] Ipv6Dst = 128'h2001_0DB8_0000_0000_0000_0000_0000_0002;

  localparam logic [ZoneBits-1:0] UntaggedZone = 4'd3;
  localparam logic [ZoneBits-1:0] DefaultZone = 4'd12;

  case_t cases[$];

  function automatic vfw_desc_t untagged(input vfw_parse_status_e status);
    vfw_desc_t d;
    d        = '0;
    d.status = status;
    d.zone   = UntaggedZone;
    return d;
  endfunction

  task automatic add_case(input string name, input bytes_t frame, input int gap,
                          input vfw_desc_t expected);
    case_t c;
    c.name     = name;
    c.frame    = frame;
    c.gap      = gap;
    c.expected = expected;
    cases.push_back(c);
  endtask

  task automatic build_cases();
    bytes_t    q;
    vfw_desc_t d;

    // IPv4 TCP SYN, window scale as the fifth option
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 60, 16'h4000, 6);
    tcp(q, 1234, 80, 32'h1122_3344, 32'h0, 10, 8'h02, 16'hFFFF);
    put32(q, 32'h0204_05B4);
    put16(q, 16'h0402);
    put16(q, 16'h080A);
    put32(q, 32'h0000_0001);
    put32(q, 32'h0000_0000);
    put8(q, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 7);
    d              = untagged(PARSE_OK);
    d.src_addr     = Ipv4Src;
    d.dst_addr     = Ipv4Dst;
    d.protocol     = 6;
    d.l4_valid     = 1'b1;
    d.src_port     = 1234;
    d.dst_port     = 80;
    d.tcp_flags    = 8'h02;
    d.seq          = 32'h1122_3344;
    d.window       = 16'hFFFF;
    d.wscale_valid = 1'b1;
    d.wscale       = 7;
    d.payload_len  = 0;
    add_case("ipv4_tcp_syn_wscale", q, 3, d);

    // IPv6 UDP behind one tag, VID 100 matches map entries 1 and 3
    q = {};
    macs(q);
    put16(q, 16'h8100);
    put16(q, 16'h2064);
    put16(q, 16'h86DD);
    ipv6(q, 16, 17);
    put16(q, 53);
    put16(q, 1000);
    put16(q, 16);
    put16(q, 0);
    fill(q, 8, 8'h55);
    d             = '0;
    d.status      = PARSE_OK;
    d.zone        = 4'd9;
    d.vlan_outer  = '{valid: 1'b1, vid: 12'd100};
    d.ipv6        = 1'b1;
    d.src_addr    = Ipv6Src;
    d.dst_addr    = Ipv6Dst;
    d.protocol    = 17;
    d.l4_valid    = 1'b1;
    d.src_port    = 53;
    d.dst_port    = 1000;
    d.payload_len = 8;
    add_case("ipv6_udp_tagged", q, 0, d);

    // IPv6 hop-by-hop, routing, first fragment, TCP ACK in a long frame
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 152, 0);
    put8(q, 43);
    put8(q, 0);
    put16(q, 16'h0104);
    put32(q, 0);
    put8(q, 44);
    put8(q, 1);
    put8(q, 0);
    put8(q, 0);
    fill(q, 12, 0);
    put8(q, 6);
    put8(q, 0);
    put16(q, 16'h0001);
    put32(q, 32'hCAFE_0001);
    tcp(q, 8080, 50000, 32'hDEAD_BEEF, 32'h0102_0304, 5, 8'h10, 16'h0200);
    fill(q, 100, 8'h77);
    d             = untagged(PARSE_OK);
    d.ipv6        = 1'b1;
    d.src_addr    = Ipv6Src;
    d.dst_addr    = Ipv6Dst;
    d.protocol    = 6;
    d.l4_valid    = 1'b1;
    d.src_port    = 8080;
    d.dst_port    = 50000;
    d.tcp_flags   = 8'h10;
    d.seq         = 32'hDEAD_BEEF;
    d.ack         = 32'h0102_0304;
    d.window      = 16'h0200;
    d.payload_len = 100;
    d.frag        = FRAG_FIRST;
    add_case("ipv6_chain_first_fragment", q, 1, d);

    // ARP behind two tags, outer VID 7 is not in the map
    q = {};
    macs(q);
    put16(q, 16'h88A8);
    put16(q, 16'h0007);
    put16(q, 16'h8100);
    put16(q, 16'hE008);
    put16(q, 16'h0806);
    pad_to(q, 60);
    d            = '0;
    d.status     = PARSE_NON_IP;
    d.zone       = DefaultZone;
    d.vlan_outer = '{valid: 1'b1, vid: 12'd7};
    d.vlan_inner = '{valid: 1'b1, vid: 12'd8};
    add_case("arp_two_tags", q, 0, d);

    // IPv4 non-first fragment of UDP, 60-byte frame
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 40, 16'h00B9, 17);
    fill(q, 20, 8'h33);
    pad_to(q, 60);
    d             = untagged(PARSE_OK);
    d.src_addr    = Ipv4Src;
    d.dst_addr    = Ipv4Dst;
    d.protocol    = 17;
    d.payload_len = 20;
    d.frag        = FRAG_NONFIRST;
    add_case("ipv4_nonfirst_fragment", q, 0, d);

    // IPv6 routing headers of 16 bytes, the fifth ends at byte 134
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 200, 43);
    for (int h = 0; h < 5; h++) begin
      put8(q, 43);
      put8(q, 1);
      fill(q, 14, 0);
    end
    fill(q, 120, 8'h11);
    d      = untagged(PARSE_TOO_DEEP);
    d.ipv6 = 1'b1;
    add_case("ipv6_chain_too_deep", q, 0, d);

    // IPv4 with IHL 4
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 40, 0, 17);
    q[14] = 8'h44;
    pad_to(q, 60);
    add_case("ipv4_ihl_short", q, 0, untagged(PARSE_MALFORMED));

    // SYN with ten NOPs before the window scale option
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 56, 0, 6);
    tcp(q, 1, 2, 32'h5, 32'h0, 9, 8'h02, 100);
    fill(q, 10, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 5);
    fill(q, 3, 0);
    d             = untagged(PARSE_OK);
    d.src_addr    = Ipv4Src;
    d.dst_addr    = Ipv4Dst;
    d.protocol    = 6;
    d.l4_valid    = 1'b1;
    d.src_port    = 1;
    d.dst_port    = 2;
    d.tcp_flags   = 8'h02;
    d.seq         = 32'h5;
    d.window      = 100;
    d.payload_len = 0;
    add_case("syn_scale_eleventh", q, 1, d);

    // SYN with nine NOPs and then a shift of 20, reported as 14
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 56, 0, 6);
    tcp(q, 1, 2, 32'h5, 32'h0, 9, 8'h12, 100);
    fill(q, 9, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 20);
    fill(q, 4, 0);
    d.tcp_flags    = 8'h12;
    d.wscale_valid = 1'b1;
    d.wscale       = 14;
    add_case("syn_scale_tenth_clamped", q, 2, d);

    // ICMP echo request
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 48, 0, 1);
    put8(q, 8);
    put8(q, 0);
    put16(q, 0);
    put16(q, 16'h1234);
    put16(q, 16'h0007);
    fill(q, 20, 8'h61);
    pad_to(q, 62);
    d             = untagged(PARSE_OK);
    d.src_addr    = Ipv4Src;
    d.dst_addr    = Ipv4Dst;
    d.protocol    = 1;
    d.l4_valid    = 1'b1;
    d.src_port    = 16'h0800;
    d.dst_port    = 16'h1234;
    d.payload_len = 20;
    add_case("icmp_echo", q, 0, d);

    // IPv6 hop-by-hop after a routing header
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 40, 43);
    put8(q, 0);
    put8(q, 0);
    fill(q, 6, 0);
    put8(q, 17);
    put8(q, 0);
    fill(q, 6, 0);
    fill(q, 24, 0);
    d      = untagged(PARSE_MALFORMED);
    d.ipv6 = 1'b1;
    add_case("ipv6_hop_not_first", q, 0, d);

    // IPv4 total length past the end of a 60-byte frame
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 100, 0, 17);
    pad_to(q, 60);
    add_case("ipv4_truncated", q, 0, untagged(PARSE_MALFORMED));

    // UDP behind seven and eight destination options headers of 8 bytes
    for (int headers = 7; headers <= 8; headers++) begin
      q = {};
      macs(q);
      put16(q, 16'h86DD);
      ipv6(q, 74, 60);
      for (int h = 0; h < headers; h++) begin
        put8(q, (h == headers - 1) ? 17 : 60);
        put8(q, 0);
        put16(q, 16'h0104);
        put32(q, 0);
      end
      put16(q, 4000 + headers);
      put16(q, 5000);
      put16(q, 74 - 8 * headers);
      put16(q, 0);
      pad_to(q, 128);
      d             = untagged(PARSE_OK);
      d.ipv6        = 1'b1;
      d.src_addr    = Ipv6Src;
      d.dst_addr    = Ipv6Dst;
      d.protocol    = 17;
      d.l4_valid    = 1'b1;
      d.src_port    = 16'(4000 + headers);
      d.dst_port    = 5000;
      d.payload_len = 14'(74 - 8 * headers - 8);
      add_case($sformatf("ipv6_udp_behind_%0d_headers", headers), q, 1, d);
    end

    // ICMPv6 echo reply behind seven headers and one tag
    q = {};
    macs(q);
    put16(q, 16'h8100);
    put16(q, 16'h0005);
    put16(q, 16'h86DD);
    ipv6(q, 70, 43);
    for (int h = 0; h < 7; h++) begin
      put8(q, (h == 6) ? 58 : 43);
      put8(q, 0);
      put16(q, 16'h0000);
      put32(q, 0);
    end
    put8(q, 129);
    put8(q, 0);
    put16(q, 0);
    put16(q, 16'hBEEF);
    put16(q, 1);
    pad_to(q, 128);
    d             = '0;
    d.status      = PARSE_OK;
    d.zone        = DefaultZone;
    d.vlan_outer  = '{valid: 1'b1, vid: 12'd5};
    d.ipv6        = 1'b1;
    d.src_addr    = Ipv6Src;
    d.dst_addr    = Ipv6Dst;
    d.protocol    = 58;
    d.l4_valid    = 1'b1;
    d.src_port    = 16'h8100;
    d.dst_port    = 16'hBEEF;
    d.payload_len = 6;
    add_case("icmpv6_echo_behind_7_headers_tagged", q, 0, d);

    // A 32-byte first header, then an 8-byte one, then a SYN at byte 94
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 124, 60);
    put8(q, 43);
    put8(q, 3);
    fill(q, 30, 0);
    put8(q, 6);
    put8(q, 0);
    fill(q, 6, 0);
    tcp(q, 443, 1025, 32'h0000_1000, 32'h0, 6, 8'h02, 16'h7210);
    put8(q, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 5);
    fill(q, 60, 8'h20);
    d              = untagged(PARSE_OK);
    d.ipv6         = 1'b1;
    d.src_addr     = Ipv6Src;
    d.dst_addr     = Ipv6Dst;
    d.protocol     = 6;
    d.l4_valid     = 1'b1;
    d.src_port     = 443;
    d.dst_port     = 1025;
    d.tcp_flags    = 8'h02;
    d.seq          = 32'h0000_1000;
    d.window       = 16'h7210;
    d.wscale_valid = 1'b1;
    d.wscale       = 5;
    d.payload_len  = 60;
    add_case("ipv6_long_first_header_syn", q, 0, d);

    // The same chain behind two tags, so the SYN sits at byte 102
    q = {};
    macs(q);
    put16(q, 16'h8100);
    put16(q, 16'h0064);
    put16(q, 16'h8100);
    put16(q, 16'h0003);
    put16(q, 16'h86DD);
    ipv6(q, 124, 60);
    put8(q, 43);
    put8(q, 3);
    fill(q, 30, 0);
    put8(q, 6);
    put8(q, 0);
    fill(q, 6, 0);
    tcp(q, 443, 1025, 32'h0000_1000, 32'h0, 6, 8'h02, 16'h7210);
    put8(q, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 9);
    fill(q, 60, 8'h20);
    d.zone       = 4'd9;
    d.vlan_outer = '{valid: 1'b1, vid: 12'd100};
    d.vlan_inner = '{valid: 1'b1, vid: 12'd3};
    d.wscale     = 9;
    add_case("ipv6_long_first_header_syn_two_tags", q, 1, d);

    // Six 8-byte headers, then a SYN at byte 102 with its shift at byte 125
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 48 + 24 + 30, 0);
    for (int h = 0; h < 6; h++) begin
      put8(q, (h == 5) ? 6 : 60);
      put8(q, 0);
      fill(q, 6, 0);
    end
    tcp(q, 22, 60000, 32'hFFFF_FFFF, 32'h0, 6, 8'h02, 16'h0400);
    put8(q, 1);
    put8(q, 3);
    put8(q, 3);
    put8(q, 2);
    fill(q, 30, 8'h31);
    d              = untagged(PARSE_OK);
    d.ipv6         = 1'b1;
    d.src_addr     = Ipv6Src;
    d.dst_addr     = Ipv6Dst;
    d.protocol     = 6;
    d.l4_valid     = 1'b1;
    d.src_port     = 22;
    d.dst_port     = 60000;
    d.tcp_flags    = 8'h02;
    d.seq          = 32'hFFFF_FFFF;
    d.window       = 16'h0400;
    d.wscale_valid = 1'b1;
    d.wscale       = 2;
    d.payload_len  = 30;
    add_case("ipv6_six_headers_syn", q, 0, d);

    // Hop-by-hop, then a non-first fragment of UDP
    q = {};
    macs(q);
    put16(q, 16'h86DD);
    ipv6(q, 16 + 40, 0);
    put8(q, 44);
    put8(q, 0);
    fill(q, 6, 0);
    put8(q, 17);
    put8(q, 0);
    put16(q, 16'h0051);
    put32(q, 32'h0000_0042);
    fill(q, 40, 8'h44);
    d             = untagged(PARSE_OK);
    d.ipv6        = 1'b1;
    d.src_addr    = Ipv6Src;
    d.dst_addr    = Ipv6Dst;
    d.protocol    = 17;
    d.payload_len = 40;
    d.frag        = FRAG_NONFIRST;
    add_case("ipv6_hop_then_nonfirst_fragment", q, 0, d);

    // UDP in a long IPv4 frame, back to back with the previous frame
    q = {};
    macs(q);
    put16(q, 16'h0800);
    ipv4(q, 1000, 0, 17);
    put16(q, 7);
    put16(q, 9);
    put16(q, 980);
    put16(q, 0);
    fill(q, 972, 8'h42);
    d             = untagged(PARSE_OK);
    d.src_addr    = Ipv4Src;
    d.dst_addr    = Ipv4Dst;
    d.protocol    = 17;
    d.l4_valid    = 1'b1;
    d.src_port    = 7;
    d.dst_port    = 9;
    d.payload_len = 972;
    add_case("ipv4_udp_long", q, 0, d);
  endtask

  // ==========================================================================
  // Driver and checker
  // ==========================================================================

  int        passed;
  int        failed;
  int        cycle;
  int        sof_cycles    [$];
  vfw_desc_t expected_queue[$];
  string     name_queue    [$];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic drive_frame(input bytes_t frame, input int index, input bit expect_desc = 1'b1);
    int beats;
    beats = (frame.size() + BeatBytes - 1) / BeatBytes;
    for (int b = 0; b < beats; b++) begin
      rx_valid      = 1'b1;
      rx_sof        = (b == 0);
      rx_handle     = '{port: 1'b1, index: 6'(index)};
      rx_beat       = '0;
      rx_beat.last  = (b == beats - 1);
      rx_beat.error = 1'b0;
      for (int i = 0; i < BeatBytes; i++) begin
        if (b * BeatBytes + i < frame.size()) begin
          rx_beat.data[8*i+:8] = frame[b*BeatBytes+i];
          rx_beat.keep[i]      = 1'b1;
        end
      end
      if (b == 0 && expect_desc) sof_cycles.push_back(cycle);
      @(negedge clk);
    end
    rx_valid = 1'b0;
    rx_sof   = 1'b0;
  endtask

  function automatic bit same(input vfw_desc_t seen, input vfw_desc_t want);
    if (want.status == PARSE_MALFORMED || want.status == PARSE_TOO_DEEP) begin
      return seen.handle == want.handle && seen.status == want.status && seen.zone == want.zone
          && seen.vlan_outer == want.vlan_outer && seen.vlan_inner == want.vlan_inner
          && seen.ipv6 == want.ipv6;
    end
    return seen === want;
  endfunction

  always @(posedge clk) begin
    if (rst_n && desc_valid) begin
      if (expected_queue.size() == 0) begin
        $error("unexpected descriptor");
        failed++;
      end else begin
        vfw_desc_t want;
        string     name;
        int        latency;
        want    = expected_queue.pop_front();
        name    = name_queue.pop_front();
        latency = cycle - sof_cycles.pop_front();
        if (!same(desc, want)) begin
          $error("%s: descriptor mismatch\n  seen %p\n  want %p", name, desc, want);
          failed++;
        end else if (latency > MaxLatency) begin
          $error("%s: latency %0d cycles", name, latency);
          failed++;
        end else begin
          $display("ok  %s (latency %0d)", name, latency);
          passed++;
        end
      end
    end
  end

  initial begin
    int index;
    rst_n    = 1'b0;
    rx_valid = 1'b0;
    rx_sof   = 1'b0;
    rx_beat  = '0;
    rx_handle = '0;
    cycle    = 0;
    passed   = 0;
    failed   = 0;
    zone_map = '0;
    zone_map.untagged_zone = UntaggedZone;
    zone_map.default_zone  = DefaultZone;
    zone_map.entries[0]    = '{valid: 1'b0, vid: 12'd100, zone: 4'd2};
    zone_map.entries[1]    = '{valid: 1'b1, vid: 12'd100, zone: 4'd9};
    zone_map.entries[3]    = '{valid: 1'b1, vid: 12'd100, zone: 4'd5};
    zone_map.entries[4]    = '{valid: 1'b1, vid: 12'd8, zone: 4'd6};
    build_cases();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Every case twice: with its own gap, then back to back
    index = 0;
    for (int round = 0; round < 2; round++) begin
      foreach (cases[c]) begin
        vfw_desc_t want;
        if (round == 0) repeat (cases[c].gap) @(negedge clk);
        want        = cases[c].expected;
        want.handle = '{port: 1'b1, index: 6'(index)};
        expected_queue.push_back(want);
        name_queue.push_back(cases[c].name);
        drive_frame(cases[c].frame, index);
        index = (index + 1) % 64;
      end
    end
    repeat (40) @(negedge clk);

    // A frame cut by reset gives no descriptor, and the next one is parsed
    drive_frame(cases[0].frame, index, 1'b0);
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    begin
      vfw_desc_t want;
      want        = cases[1].expected;
      want.handle = '{port: 1'b1, index: 6'(index + 1)};
      expected_queue.push_back(want);
      name_queue.push_back({cases[1].name, "_after_reset"});
      drive_frame(cases[1].frame, index + 1);
    end
    repeat (40) @(negedge clk);

    if (expected_queue.size() != 0) begin
      $error("%0d descriptors missing", expected_queue.size());
      failed += expected_queue.size();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS: test-parser_smoke");
    end else begin
      $error("FAIL: test-parser_smoke");
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
