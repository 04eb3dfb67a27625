// ============================================================================
// vfw_parser_gen.svh : constrained-random frames and zone maps
// ============================================================================

class vfw_frame_gen;

  vfw_zone_map_t zone_map;
  int unsigned   long_percent;

  function new();
    long_percent = 4;
    zone_map     = random_zone_map();
  endfunction

  static function int pick(int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  // ==========================================================================
  // Zone map
  // ==========================================================================

  // A few VIDs repeat so the lowest matching entry matters.
  static function vfw_zone_map_t random_zone_map();
    vfw_zone_map_t map;
    for (int i = 0; i < VlanMapEntries; i++) begin
      map.entries[i].valid = ($urandom_range(3, 0) != 0);
      map.entries[i].vid   = 12'(16 * $urandom_range(7, 1));
      map.entries[i].zone  = 4'($urandom);
    end
    map.untagged_zone = 4'($urandom);
    map.default_zone  = 4'($urandom);
    return map;
  endfunction

  function bit [11:0] random_vid();
    case (pick(4))
      0, 1:    return zone_map.entries[pick(VlanMapEntries)].vid;
      2:       return 12'(16 * $urandom_range(8, 1));
      default: return 12'($urandom);
    endcase
  endfunction

  // ==========================================================================
  // Pieces
  // ==========================================================================

  function void random_l2(vfw_frame_builder b);
    int roll;
    roll = pick(10);
    b.tags = (roll < 5) ? 0 : (roll < 8) ? 1 : 2;
    random_ignored(b);
    for (int t = 0; t < 3; t++)
      b.set_tag(t, pick(2) ? TagC : TagS, random_vid(), 4'($urandom));
  endfunction

  // Fields the parse ignores
  function void random_ignored(vfw_frame_builder b);
    b.dst_mac       = {$urandom, $urandom};
    b.src_mac       = {$urandom, $urandom};
    b.tos           = 8'($urandom);
    b.ident         = 16'($urandom);
    b.ttl           = 8'($urandom);
    b.flow_label    = 20'($urandom);
    b.reserved_flag = (pick(8) == 0);
    b.bad_checksum  = (pick(8) == 0);
  endfunction

  function void random_addresses(vfw_frame_builder b);
    b.src_addr = {$urandom, $urandom, $urandom, $urandom};
    b.dst_addr = {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function void random_tcp_options(vfw_frame_builder b);
    int count;
    int kind;
    int room;
    bit scaled;
    scaled = 1'b0;
    b.tcp_options.delete();
    count = pick(12);
    for (int i = 0; i < count; i++) begin
      room = 40 - b.tcp_options.size();
      kind = pick(9);
      if (kind <= 2 && room >= 1) begin
        b.tcp_options.push_back(8'd1);
      end else if (kind <= 4 && room >= 3 && (!scaled || pick(10) == 0)) begin
        scaled = 1'b1;
        b.tcp_options.push_back(8'd3);
        b.tcp_options.push_back(8'd3);
        b.tcp_options.push_back(8'($urandom_range(16, 0)));
      end else if (kind == 5 && room >= 4) begin
        b.tcp_options.push_back(8'd2);
        b.tcp_options.push_back(8'd4);
        b.tcp_options.push_back(8'h05);
        b.tcp_options.push_back(8'hb4);
      end else if (kind == 6 && room >= 10) begin
        b.tcp_options.push_back(8'd8);
        b.tcp_options.push_back(8'd10);
        for (int k = 0; k < 8; k++) b.tcp_options.push_back(8'($urandom));
      end else if (kind == 7 && room >= 2) begin
        b.tcp_options.push_back(8'd4);
        b.tcp_options.push_back(8'd2);
      end else if (room >= 1) begin
        // Rare: end of list, or a bad length
        b.tcp_options.push_back(pick(2) ? 8'd0 : 8'd30);
        if (room >= 2) b.tcp_options.push_back(8'(pick(3)));
      end
    end
    while (b.tcp_options.size() % 4 != 0) b.tcp_options.push_back(pick(2) ? 8'd1 : 8'd0);
  endfunction

  function void random_l4(vfw_frame_builder b, bit ipv6);
    int roll;
    roll = pick(20);
    if (roll < 8) b.protocol = ProtoTcp;
    else if (roll < 13) b.protocol = ProtoUdp;
    else if (roll < 16) b.protocol = ipv6 ? ProtoIcmpV6 : ProtoIcmp;
    else if (roll < 17) b.protocol = ipv6 ? ProtoIcmp : ProtoIcmpV6;
    else b.protocol = 8'($urandom_range(255, 0));
    if (ipv6 && (b.protocol == 0 || b.protocol == 43 || b.protocol == 44 || b.protocol == 60))
      b.protocol = 8'd59;

    b.src_port  = 16'($urandom);
    b.dst_port  = 16'($urandom);
    b.seq       = $urandom;
    b.ack       = $urandom;
    b.window    = 16'($urandom);
    b.tcp_flags = 8'($urandom);
    if (pick(2)) b.tcp_flags[TcpSyn] = 1'b1;
    if (b.protocol == ProtoTcp) random_tcp_options(b);
    case (pick(4))
      0: b.icmp_type = ipv6 ? 8'd128 : 8'd8;
      1: b.icmp_type = ipv6 ? 8'd129 : 8'd0;
      default: b.icmp_type = 8'($urandom);
    endcase
    b.icmp_code = 8'(pick(4));
    b.icmp_id   = 16'($urandom);
  endfunction

  function void random_ipv4(vfw_frame_builder b);
    b.ethertype = EthIpv4;
    b.ihl       = (pick(3) == 0) ? $urandom_range(15, 6) : 5;
    b.ipv4_options.delete();
    for (int i = 0; i < 40; i++) b.ipv4_options.push_back(8'($urandom));
    b.dont_frag = pick(2);
    random_addresses(b);
    random_l4(b, 1'b0);
  endfunction

  function void random_chain(vfw_frame_builder b, int count, bit allow_fragment);
    int kind;
    for (int i = 0; i < count; i++) begin
      kind = pick(allow_fragment ? 4 : 3);
      if (i == 0 && kind == 0) b.add_ext(ExtHopByHop, 8'(pick(8) == 0 ? pick(12) : pick(3)));
      else if (kind <= 1) b.add_ext(ExtRouting, 8'(pick(8) == 0 ? pick(12) : pick(4)));
      else if (kind == 2) b.add_ext(ExtDestOpts, 8'(pick(3)));
      else b.add_fragment(13'd0, 1'b0);
    end
  endfunction

  function void random_ipv6(vfw_frame_builder b);
    b.ethertype = EthIpv6;
    b.version   = 4'd6;
    random_addresses(b);
    random_l4(b, 1'b1);
    random_chain(b, pick(5) == 0 ? $urandom_range(4, 2) : pick(2), 1'b0);
  endfunction

  function void random_size(vfw_frame_builder b);
    int header;
    int roll;
    header = b.l4_offset() + 60;
    roll   = pick(100);
    if (roll < int'(long_percent)) begin
      b.payload_bytes = $urandom_range(MaxFrameBytes - header, 100);
    end else if (roll < 10) begin
      b.payload_bytes = pick(4);
      b.frame_min     = $urandom_range(130, 126);
    end else begin
      b.payload_bytes = pick(3) == 0 ? pick(8) : $urandom_range(240, 0);
    end
  endfunction

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  function vfw_bytes_t normal(vfw_frame_builder b, output string label);
    random_l2(b);
    if (pick(2)) begin
      random_ipv4(b);
      label = "ipv4";
    end else begin
      random_ipv6(b);
      label = "ipv6";
    end
    random_size(b);
    return b.build();
  endfunction

  function vfw_bytes_t fragment(vfw_frame_builder b, output string label);
    random_l2(b);
    if (pick(2)) begin
      random_ipv4(b);
      b.more_frags  = pick(2);
      b.frag_offset = pick(2) ? 13'd0 : 13'($urandom_range(8191, 1));
      if (b.frag_offset != 0 && pick(2)) b.l4_cut = pick(8);
      label = "ipv4 fragment";
    end else begin
      random_ipv6(b);
      b.ext_type.delete();
      b.ext_len.delete();
      b.ext_offset.delete();
      b.ext_more.delete();
      random_chain(b, pick(3), 1'b0);
      b.add_fragment(pick(2) ? 13'd0 : 13'($urandom_range(8191, 1)), pick(2));
      if (pick(2)) b.add_ext(ExtDestOpts, 8'(pick(2)));
      label = "ipv6 fragment";
    end
    random_size(b);
    return b.build();
  endfunction

  function vfw_bytes_t non_ip(vfw_frame_builder b, output string label);
    random_l2(b);
    case (pick(5))
      0: b.ethertype = EthArp;
      1: b.ethertype = 16'h88CC;
      2: b.ethertype = 16'h86DC;
      3: begin
        b.tags      = 3;
        b.ethertype = pick(2) ? EthIpv4 : EthIpv6;
        random_addresses(b);
      end
      default: b.ethertype = 16'($urandom);
    endcase
    b.payload_bytes = $urandom_range(200, 40);
    label = "non-ip";
    return b.build();
  endfunction

  function vfw_bytes_t malformed(vfw_frame_builder b, output string label);
    random_l2(b);
    if (pick(2)) begin
      random_ipv4(b);
      case (pick(7))
        0: begin b.version = 4'($urandom); label = "ipv4 version"; end
        1: begin b.ihl = pick(5); label = "ipv4 ihl"; end
        2: begin
          b.length_forced = 1'b1;
          b.length_value  = $urandom_range(b.ihl * 4, 0);
          label = "ipv4 total below header";
        end
        3: begin b.length_delta = $urandom_range(3, 1); label = "ipv4 total past frame"; end
        4: begin b.l4_cut = pick(20); label = "ipv4 cut l4"; end
        5: begin b.protocol = ProtoTcp; b.data_offset = pick(5); label = "tcp offset"; end
        default: begin
          b.protocol = ProtoTcp;
          b.data_offset = $urandom_range(15, 6);
          b.tcp_options.delete();
          b.l4_cut = 20;
          label = "tcp offset past payload";
        end
      endcase
    end else begin
      random_ipv6(b);
      case (pick(7))
        0: begin b.version = 4'($urandom); label = "ipv6 version"; end
        1: begin b.length_forced = 1'b1; b.length_value = 0; label = "ipv6 length zero"; end
        2: begin b.length_delta = $urandom_range(3, 1); label = "ipv6 length past frame"; end
        3: begin
          b.add_ext(ExtRouting, 8'd0);
          b.add_ext(ExtHopByHop, 8'd0);
          label = "ipv6 late hop-by-hop";
        end
        4: begin
          b.add_ext(ExtDestOpts, 8'(pick(3)));
          b.l4_cut = 0;
          b.length_delta = -$urandom_range(16, 1);
          label = "ipv6 chain past length";
        end
        5: begin b.l4_cut = pick(20); label = "ipv6 cut l4"; end
        default: begin b.protocol = ProtoTcp; b.data_offset = pick(5); label = "tcp offset"; end
      endcase
    end
    b.payload_bytes = pick(3) ? pick(30) : $urandom_range(200, 0);
    if (pick(8) == 0) b.payload_bytes = $urandom_range(2000, 100);
    return b.build();
  endfunction

  // Chains and headers that reach the parse depth
  function vfw_bytes_t depth(vfw_frame_builder b, output string label);
    int target;
    int fragments;
    fragments = 0;
    random_l2(b);
    random_ipv6(b);
    b.ext_type.delete();
    b.ext_len.delete();
    b.ext_offset.delete();
    b.ext_more.delete();
    target = $urandom_range(136, 96);
    if (pick(3) == 0) b.add_ext(ExtHopByHop, 8'(pick(2)));
    while (b.l4_offset() < target) begin
      case (pick(4))
        0: if (fragments++ == 0 || pick(8) == 0) b.add_fragment(13'd0, pick(2));
        1: b.add_ext(ExtDestOpts, 8'(pick(3)));
        default: b.add_ext(ExtRouting, 8'(pick(5)));
      endcase
    end
    if (pick(4) == 0) begin
      b.protocol = ProtoTcp;
      b.tcp_options.delete();
    end
    b.payload_bytes = pick(2) ? $urandom_range(400, 40) : pick(16);
    if (pick(6) == 0) b.frame_min = $urandom_range(129, 120);
    label = "depth";
    return b.build();
  endfunction

  // Byte flips in the headers of a good frame
  function vfw_bytes_t mutated(vfw_frame_builder b, output string label);
    vfw_bytes_t frame;
    string      inner;
    int         flips;
    int         position;
    frame = pick(3) ? normal(b, inner) : depth(b, inner);
    flips = $urandom_range(4, 1);
    for (int i = 0; i < flips; i++) begin
      position = $urandom_range(frame.size() < 128 ? frame.size() - 1 : 127, 12);
      frame[position] = pick(3) ? 8'($urandom) : frame[position] ^ (8'h01 << pick(8));
    end
    label = {"mutated ", inner};
    return frame;
  endfunction

  function vfw_bytes_t garbage(vfw_frame_builder b, output string label);
    vfw_bytes_t frame;
    int         size;
    size = (pick(10) == 0) ? $urandom_range(MaxFrameBytes, 60) : $urandom_range(300, 60);
    for (int i = 0; i < size; i++) frame.push_back(8'($urandom));
    case (pick(4))
      0: begin frame[12] = 8'h08; frame[13] = 8'h00; end
      1: begin frame[12] = 8'h86; frame[13] = 8'hDD; end
      2: begin frame[12] = 8'h81; frame[13] = 8'h00; frame[16] = 8'h86; frame[17] = 8'hDD; end
      default: ;
    endcase
    label = "garbage";
    return frame;
  endfunction

  // Aims at one bin of status x protocol x tags x fragment x extension
  // headers; the model decides what the frame really is.
  function vfw_bytes_t targeted(vfw_frame_builder b, output string label);
    int  proto;
    int  frag;
    int  ext;
    int  status;
    bit  ipv6;
    bit [7:0] protocols[5] = '{ProtoTcp, ProtoUdp, ProtoIcmp, ProtoIcmpV6, 8'd47};
    random_l2(b);
    ipv6   = pick(3) != 0;
    proto  = pick(5);
    frag   = pick(3);
    ext    = pick(5);
    status = pick(3);
    if (ipv6) random_ipv6(b);
    else random_ipv4(b);
    b.protocol = protocols[proto];
    if (b.protocol == ProtoTcp && b.tcp_options.size() == 0) random_tcp_options(b);
    if (ipv6) begin
      b.ext_type.delete();
      b.ext_len.delete();
      b.ext_offset.delete();
      b.ext_more.delete();
      random_chain(b, (frag == 0) ? ext : (ext > 0 ? ext - 1 : 0), frag == 0);
      if (frag != 0) begin
        b.add_fragment(frag == 2 ? 13'($urandom_range(8191, 1)) : 13'd0, frag == 1 ? 1'b1 : 1'(pick(2)));
        if (pick(2)) b.add_ext(ExtDestOpts, 8'(pick(2)));
      end
    end else begin
      b.more_frags  = (frag == 1) || (frag == 2 && pick(2));
      b.frag_offset = (frag == 2) ? 13'($urandom_range(8191, 1)) : 13'd0;
    end
    b.payload_bytes = $urandom_range(120, 0);
    case (status)
      1: begin
        case (pick(9))
          0, 1, 2, 3: b.l4_cut = pick(b.protocol == ProtoTcp ? 20 : 8);
          4: begin
            b.length_delta  = $urandom_range(4, 1);
            b.payload_bytes = pick(16);
          end
          5: b.version = 4'($urandom);
          6: begin
            if (ipv6) b.add_ext(ExtHopByHop, 8'(pick(2)));
            else b.ihl = pick(5);
          end
          default: begin
            if (b.protocol == ProtoTcp) b.data_offset = pick(2) ? pick(5) : $urandom_range(15, 6);
            else b.l4_cut = pick(8);
            if (b.data_offset > 5) b.l4_cut = 20;
          end
        endcase
        label = "targeted malformed";
      end
      2: begin
        // One header long enough to put the L4 header across the depth
        if (ipv6) begin
          int needed;
          needed = $urandom_range(140, 104) - b.l4_offset();
          if (needed > 0) b.add_ext(pick(2) ? ExtRouting : ExtDestOpts, 8'((needed + 7) / 8 - 1));
        end
        b.payload_bytes = $urandom_range(300, 20);
        label = "targeted depth";
      end
      default: label = "targeted";
    endcase
    return b.build();
  endfunction

  function vfw_bytes_t next(output string label);
    vfw_frame_builder b;
    int               roll;
    b    = new();
    roll = pick(100);
    if (roll < 30) return normal(b, label);
    if (roll < 38) return fragment(b, label);
    if (roll < 43) return non_ip(b, label);
    if (roll < 55) return malformed(b, label);
    if (roll < 64) return depth(b, label);
    if (roll < 85) return targeted(b, label);
    if (roll < 97) return mutated(b, label);
    return garbage(b, label);
  endfunction

endclass
