// ============================================================================
// vfw_tb_traffic.svh : frame recipes and random mixes
// ============================================================================

typedef enum int {
  MIX_IP,
  MIX_NON_IP,
  MIX_MALFORMED,
  MIX_TOO_DEEP,
  MIX_FRAGMENT,
  MIX_THREE_TAGS
} vfw_mix_e;

class vfw_traffic;
  // Status each recipe means to produce, for the environment self-check
  vfw_parse_status_e intended;
  string             recipe;

  // Stream length from a wire length
  static function int stream_len(int wire_len);
    return wire_len - 4;
  endfunction

  function vfw_packet base(int length, int tags = 0, bit [11:0] outer = 0, bit [11:0] inner = 0);
    vfw_packet pkt = new();
    pkt.frame_len  = length;
    pkt.tags       = tags;
    pkt.tag_tpid   = '{16'h88A8, 16'h8100, 16'h8100};
    if ($urandom_range(0, 1) != 0) pkt.tag_tpid[0] = 16'h8100;
    if ($urandom_range(0, 3) == 0) pkt.tag_tpid[1] = 16'h88A8;
    pkt.tag_vid    = '{outer, inner, 12'h0};
    pkt.src_addr   = {96'h0, $urandom()};
    pkt.dst_addr   = {96'h0, $urandom()};
    pkt.src_port   = 16'($urandom());
    pkt.dst_port   = 16'($urandom());
    pkt.smac       = {16'h0200, $urandom()};
    pkt.dmac       = {16'h0200, $urandom()};
    return pkt;
  endfunction

  function vfw_packet ip(int length, int tags = 0, bit [11:0] outer = 0, bit [11:0] inner = 0);
    vfw_packet pkt = base(length, tags, outer, inner);
    int        pick = $urandom_range(0, 5);
    intended = PARSE_OK;
    recipe   = "ip";
    if ($urandom_range(0, 2) == 0) begin
      pkt.l3       = L3_IPV6;
      pkt.src_addr = {$urandom(), $urandom(), $urandom(), $urandom()};
      pkt.dst_addr = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    case (pick)
      0, 1: pkt.protocol = ProtoUdp;
      2, 3: begin
        pkt.protocol  = ProtoTcp;
        pkt.tcp_flags = 8'h10;
        pkt.seq       = $urandom();
        pkt.ack       = $urandom();
      end
      4: pkt.protocol = (pkt.l3 == L3_IPV6) ? ProtoIcmpV6 : ProtoIcmp;
      default: pkt.protocol = 8'd47;
    endcase
    if (pkt.l3 == L3_IPV4 && $urandom_range(0, 3) == 0) pkt.ihl = $urandom_range(6, 15);
    if (pkt.l3 == L3_IPV6 && $urandom_range(0, 3) == 0) pkt.add_ext(43, 8 * $urandom_range(1, 3));

    // A protocol without a parsed header still needs a non-empty IPv6 payload
    if (pick == 5) begin
      int headers = pkt.l2_bytes() + pkt.l3_header_bytes();
      pkt.payload = (length > headers + 8) ? length - headers : 8;
    end
    return pkt;
  endfunction

  function vfw_packet non_ip(int length, int tags = 0, bit [11:0] outer = 0,
                             bit [11:0] inner = 0);
    vfw_packet pkt = base(length, tags, outer, inner);
    bit [15:0] types[5] = '{16'h0806, 16'h88CC, 16'h8847, 16'h0842, 16'h9000};
    pkt.l3        = L3_NONE;
    pkt.ethertype = types[$urandom_range(0, 4)];
    intended      = PARSE_NON_IP;
    recipe        = "non-ip";
    return pkt;
  endfunction

  function vfw_packet three_tags(int length);
    vfw_packet pkt = base(length, 3, 12'd5, 12'd6);
    pkt.tag_tpid = '{16'h88A8, 16'h8100, 16'h8100};
    pkt.l3       = L3_IPV4;
    intended     = PARSE_NON_IP;
    recipe       = "three tags";
    return pkt;
  endfunction

  // Malformed variants; length chosen by the recipe where it matters
  function vfw_packet malformed(int tags = 0, bit [11:0] outer = 0, int variant = -1);
    vfw_packet pkt = base(60, tags, outer, 12'd0);
    if (variant < 0) variant = $urandom_range(0, 11);
    intended = PARSE_MALFORMED;
    pkt.protocol = ProtoUdp;
    case (variant)
      0: begin
        pkt.ip_version = 5;
        recipe = "ipv4 version";
      end
      1: begin
        pkt.ihl = 4;
        pkt.payload = 20;
        recipe = "ipv4 ihl below 5";
      end
      2: begin
        pkt.length_force = 16;
        recipe = "ipv4 total length below header";
      end
      3: begin
        pkt.frame_len = $urandom_range(60, 128);
        pkt.payload = 0;
        pkt.length_adjust = 200;
        recipe = "ipv4 total length past frame";
      end
      4: begin
        pkt.l3 = L3_IPV6;
        pkt.ip_version = 4;
        pkt.frame_len = 100;
        recipe = "ipv6 version";
      end
      5: begin
        pkt.l3 = L3_IPV6;
        pkt.length_force = 0;
        pkt.frame_len = 100;
        recipe = "ipv6 payload length zero";
      end
      6: begin
        pkt.l3 = L3_IPV6;
        pkt.frame_len = 110;
        pkt.payload = 0;
        pkt.length_adjust = 100;
        recipe = "ipv6 payload past frame";
      end
      7: begin
        pkt.l3 = L3_IPV6;
        pkt.frame_len = 200;
        pkt.add_ext(60, 8);
        pkt.add_ext(0, 8);
        recipe = "hop-by-hop not first";
      end
      8: begin
        pkt.l3 = L3_IPV6;
        pkt.frame_len = 200;
        pkt.protocol = 8'd59;
        pkt.add_ext(43, 16);
        pkt.payload = 0;
        pkt.length_force = 8;
        pkt.pad_extra = 64;
        recipe = "extension past payload length";
      end
      9: begin
        pkt.protocol = ProtoTcp;
        pkt.data_offset = 4;
        recipe = "tcp data offset below 5";
      end
      10: begin
        pkt.protocol = ProtoUdp;
        pkt.payload = 0;
        pkt.length_force = 20 + 4;
        recipe = "udp past ip length";
      end
      default: begin
        pkt.protocol = ProtoTcp;
        pkt.l3 = L3_IPV6;
        pkt.tags = 2;
        pkt.frame_len = 60;
        pkt.payload = 0;
        pkt.truncate_to = 60;
        recipe = "truncated ipv6 header";
      end
    endcase
    return pkt;
  endfunction

  // IPv6 chain whose last extension ends past byte 128 of a long frame
  function vfw_packet too_deep(int length = 300, int tags = 0, bit [11:0] outer = 0);
    vfw_packet pkt = base(length < 200 ? 200 : length, tags, outer, 12'd0);
    int        used;
    pkt.l3       = L3_IPV6;
    pkt.protocol = ProtoTcp;
    used = 14 + 4 * tags + 40;
    pkt.add_ext(0, 8);
    used += 8;
    while (used <= ParseDepth) begin
      int size = 8 * $urandom_range(1, 4);
      pkt.add_ext(($urandom_range(0, 1) != 0) ? 8'd43 : 8'd60, size);
      used += size;
    end
    intended = PARSE_TOO_DEEP;
    recipe   = "ipv6 chain past depth";
    return pkt;
  endfunction

  // TCP header that starts inside the depth but ends past it
  function vfw_packet tcp_past_depth(int length = 300);
    vfw_packet pkt = base(length, 0, 0, 0);
    pkt.l3       = L3_IPV6;
    pkt.protocol = ProtoTcp;
    pkt.add_ext(60, 40);
    pkt.add_ext(43, 24);
    intended = PARSE_TOO_DEEP;
    recipe   = "tcp header past depth";
    return pkt;
  endfunction

  function vfw_packet fragment(int length, bit first, int tags = 0, bit [11:0] outer = 0);
    vfw_packet pkt = base(length, tags, outer, 12'd0);
    pkt.protocol = ProtoUdp;
    if ($urandom_range(0, 1) != 0) begin
      pkt.l3 = L3_IPV6;
      pkt.add_ext(44, 8, first ? 0 : $urandom_range(1, 8000), 1);
    end else begin
      pkt.frag_offset = first ? 0 : $urandom_range(1, 8000);
      pkt.more_frags  = 1;
    end
    intended = PARSE_OK;
    recipe   = first ? "first fragment" : "non-first fragment";
    return pkt;
  endfunction

  function int random_length(int small_percent = 70);
    if ($urandom_range(0, 99) < small_percent) return $urandom_range(60, 200);
    return $urandom_range(60, MaxFrameBytes);
  endfunction

  function vfw_packet mix(vfw_mix_e kind, int length, int tags, bit [11:0] outer);
    case (kind)
      MIX_NON_IP:     return non_ip(length, tags, outer, 12'd7);
      MIX_MALFORMED:  return malformed(tags, outer);
      MIX_TOO_DEEP:   return too_deep(length, tags, outer);
      MIX_FRAGMENT:   return fragment(length, $urandom_range(0, 1), tags, outer);
      MIX_THREE_TAGS: return three_tags(length);
      default:        return ip(length, tags, outer, 12'd9);
    endcase
  endfunction

  function vfw_mix_e random_kind();
    int pick = $urandom_range(0, 99);
    if (pick < 55) return MIX_IP;
    if (pick < 70) return MIX_NON_IP;
    if (pick < 80) return MIX_MALFORMED;
    if (pick < 88) return MIX_TOO_DEEP;
    if (pick < 97) return MIX_FRAGMENT;
    return MIX_THREE_TAGS;
  endfunction
endclass
