// ============================================================================
// vfw_parser_model.svh : parser reference model
// ============================================================================

// ============================================================================
// Expected descriptor
// ============================================================================

// Where the rules leave a result open, the model names the second accepted
// status, or marks a field that is then not compared.
typedef struct {
  vfw_desc_t         desc;
  bit                alt_ok;
  vfw_parse_status_e alt_status;
  bit                payload_open;
  bit                wscale_open;
  bit                frag_open;
  int                ext_count;
  int                tags;
  int                proto_class;
  string             note;
} vfw_expect_t;

// Protocol classes for coverage
localparam int ClassTcp    = 0;
localparam int ClassUdp    = 1;
localparam int ClassIcmp   = 2;
localparam int ClassIcmpV6 = 3;
localparam int ClassOther  = 4;
localparam int ClassNone   = 5;

class vfw_parser_model;

  bit [7:0] frame[$];
  int       len;
  bit       known;

  vfw_expect_t cur;
  bit          malformed;
  bit          deep;
  bit          open_status;
  bit          nonfirst;
  bit          have_protocol;
  int          l4_offset;
  int          ip_payload;

  // ==========================================================================
  // Byte access
  // ==========================================================================

  function bit [7:0] at(int index);
    if (index < 0 || index >= frame.size()) return 8'h00;
    return frame[index];
  endfunction

  function bit [15:0] at16(int index);
    return {at(index), at(index + 1)};
  endfunction

  function bit [31:0] at32(int index);
    return {at(index), at(index + 1), at(index + 2), at(index + 3)};
  endfunction

  function bit [127:0] at128(int index);
    bit [127:0] value;
    value = '0;
    for (int i = 0; i < 16; i++) value = {value[119:0], at(index + i)};
    return value;
  endfunction

  static function bit is_tag(bit [15:0] ethertype);
    return ethertype == 16'h8100 || ethertype == 16'h88A8;
  endfunction

  static function bit [ZoneBits-1:0] zone_of(vfw_vlan_t outer, vfw_zone_map_t zone_map);
    if (!outer.valid) return zone_map.untagged_zone;
    for (int i = 0; i < VlanMapEntries; i++) begin
      if (zone_map.entries[i].valid && zone_map.entries[i].vid == outer.vid)
        return zone_map.entries[i].zone;
    end
    return zone_map.default_zone;
  endfunction

  // ==========================================================================
  // Parse
  // ==========================================================================

  function vfw_expect_t parse(vfw_bytes_t bytes, vfw_handle_t handle, vfw_zone_map_t zone_map);
    bit [15:0] ethertype;
    bit [15:0] tci;
    int        l3_offset;

    frame         = bytes;
    len           = bytes.size();
    known         = (len <= ParseDepth);
    cur.desc      = '0;
    cur.alt_ok    = 1'b0;
    cur.alt_status = PARSE_OK;
    cur.payload_open = 1'b0;
    cur.wscale_open  = 1'b0;
    cur.frag_open    = 1'b0;
    cur.ext_count    = 0;
    cur.tags         = 0;
    cur.proto_class  = ClassNone;
    cur.note         = "";
    malformed     = 1'b0;
    deep          = 1'b0;
    open_status   = 1'b0;
    nonfirst      = 1'b0;
    have_protocol = 1'b0;
    l4_offset     = 0;
    ip_payload    = 0;
    cur.desc.handle = handle;

    // VLAN tags
    ethertype = at16(12);
    l3_offset = 14;
    if (is_tag(ethertype)) begin
      tci = at16(14);
      cur.desc.vlan_outer.valid = 1'b1;
      cur.desc.vlan_outer.vid   = tci[VlanIdBits-1:0];
      ethertype = at16(16);
      l3_offset = 18;
      cur.tags  = 1;
      if (is_tag(ethertype)) begin
        tci = at16(18);
        cur.desc.vlan_inner.valid = 1'b1;
        cur.desc.vlan_inner.vid   = tci[VlanIdBits-1:0];
        ethertype = at16(20);
        l3_offset = 22;
        cur.tags  = 2;
      end
    end
    cur.desc.zone = zone_of(cur.desc.vlan_outer, zone_map);

    if (ethertype != 16'h0800 && ethertype != 16'h86DD) begin
      cur.desc.status = PARSE_NON_IP;
      return cur;
    end
    cur.desc.ipv6 = (ethertype == 16'h86DD);

    if (cur.desc.ipv6) parse_ipv6(l3_offset);
    else parse_ipv4(l3_offset);
    if (!malformed && !deep) parse_l4();

    if (have_protocol) cur.proto_class = class_of(cur.desc.protocol);
    if (malformed) begin
      cur.desc.status = PARSE_MALFORMED;
    end else if (deep) begin
      cur.desc.status = PARSE_TOO_DEEP;
      if (open_status) begin
        cur.alt_ok     = 1'b1;
        cur.alt_status = PARSE_MALFORMED;
      end
    end else begin
      cur.desc.status = PARSE_OK;
    end
    return cur;
  endfunction

  static function int class_of(bit [7:0] protocol);
    case (protocol)
      ProtoTcp:    return ClassTcp;
      ProtoUdp:    return ClassUdp;
      ProtoIcmp:   return ClassIcmp;
      ProtoIcmpV6: return ClassIcmpV6;
      default:     return ClassOther;
    endcase
  endfunction

  // ==========================================================================
  // IPv4
  // ==========================================================================

  function void parse_ipv4(int l3_offset);
    int        version;
    int        ihl;
    int        total;
    bit [15:0] fragment;

    version = at(l3_offset) >> 4;
    ihl     = at(l3_offset) & 8'h0F;
    total   = at16(l3_offset + 2);
    if (version != 4 || ihl < 5 || total < ihl * 4 || (known && l3_offset + total > len)) begin
      malformed = 1'b1;
      return;
    end

    cur.desc.src_addr = {80'h0, 16'hFFFF, at32(l3_offset + 12)};
    cur.desc.dst_addr = {80'h0, 16'hFFFF, at32(l3_offset + 16)};
    cur.desc.protocol = at(l3_offset + 9);
    have_protocol     = 1'b1;
    l4_offset         = l3_offset + ihl * 4;
    ip_payload        = total - ihl * 4;

    fragment = at16(l3_offset + 6);
    if (fragment[12:0] != 0) begin
      cur.desc.frag = FRAG_NONFIRST;
      nonfirst      = 1'b1;
    end else if (fragment[13]) begin
      cur.desc.frag = FRAG_FIRST;
    end
  endfunction

  // ==========================================================================
  // IPv6 and its extension chain
  // ==========================================================================

  function void parse_ipv6(int l3_offset);
    int        version;
    int        payload;
    int        position;
    int        ext_total;
    int        size;
    int        fragments;
    bit        first;
    bit [7:0]  next_header;
    bit [7:0]  following;
    bit [15:0] fragment;

    version = at(l3_offset) >> 4;
    payload = at16(l3_offset + 4);
    if (version != 6 || payload == 0 || (known && l3_offset + 40 + payload > len)) begin
      malformed = 1'b1;
      return;
    end
    cur.desc.src_addr = at128(l3_offset + 8);
    cur.desc.dst_addr = at128(l3_offset + 24);

    next_header = at(l3_offset + 6);
    position    = l3_offset + 40;
    ext_total   = 0;
    fragments   = 0;
    first       = 1'b1;
    while (next_header == 8'd0 || next_header == 8'd43 || next_header == 8'd60 ||
           next_header == 8'd44) begin
      if (next_header == 8'd0 && !first) begin
        malformed = 1'b1;
        return;
      end

      // Header size, when its length byte is in sight
      if (next_header == 8'd44) size = 8;
      else if (position + 1 < ParseDepth && position + 1 < len) size = (at(position + 1) + 1) * 8;
      else size = -1;

      if (size < 0) begin
        if (known) begin
          malformed = 1'b1;
          return;
        end
        // The header is past the depth and its length byte is out of sight.
        // Even its smallest size overruns the payload length here, which one
        // reading of the precedence makes malformed.
        deep = 1'b1;
        if (position + 8 - (l3_offset + 40) > payload) open_status = 1'b1;
        return;
      end

      if (position + size - (l3_offset + 40) > payload || (known && position + size > len)) begin
        malformed = 1'b1;
        return;
      end
      if (position + size > ParseDepth) begin
        deep = 1'b1;
        return;
      end

      cur.ext_count++;
      following = at(position);
      if (next_header == 8'd44) begin
        fragments++;
        if (fragments > 1) cur.frag_open = 1'b1;
        fragment = at16(position + 2);
        if (fragment[15:3] != 0) begin
          cur.desc.frag     = FRAG_NONFIRST;
          cur.desc.protocol = following;
          have_protocol     = 1'b1;
          nonfirst          = 1'b1;
          ext_total        += size;
          ip_payload        = payload - ext_total;
          l4_offset         = position + size;
          return;
        end
        if (fragment[0]) cur.desc.frag = FRAG_FIRST;
      end
      ext_total  += size;
      position   += size;
      next_header = following;
      first       = 1'b0;
    end

    cur.desc.protocol = next_header;
    have_protocol     = 1'b1;
    l4_offset         = position;
    ip_payload        = payload - ext_total;
  endfunction

  // ==========================================================================
  // L4
  // ==========================================================================

  function void set_payload(int value);
    if (value > (1 << FrameLenBits) - 1) cur.payload_open = 1'b1;
    cur.desc.payload_len = value[FrameLenBits-1:0];
  endfunction

  function void parse_l4();
    int       needed;
    int       data_offset;
    bit [7:0] protocol;
    bit [7:0] icmp_type;

    if (nonfirst) begin
      set_payload(ip_payload);
      return;
    end

    protocol = cur.desc.protocol;
    case (protocol)
      ProtoTcp:                       needed = 20;
      ProtoUdp, ProtoIcmp, ProtoIcmpV6: needed = 8;
      default:                        needed = 0;
    endcase
    if (needed == 0) begin
      set_payload(ip_payload);
      return;
    end

    if (ip_payload < needed || (known && l4_offset + needed > len)) begin
      malformed = 1'b1;
      return;
    end
    if (l4_offset + needed > ParseDepth) begin
      deep = 1'b1;
      // A TCP header cut by the depth may still show a bad data offset, which
      // one reading of the precedence makes malformed.
      if (protocol == ProtoTcp && l4_offset + 12 < ParseDepth) begin
        data_offset = at(l4_offset + 12) >> 4;
        if (data_offset < 5 || ip_payload < data_offset * 4) open_status = 1'b1;
      end
      return;
    end

    cur.desc.l4_valid = 1'b1;
    cur.desc.src_port = at16(l4_offset);
    case (protocol)
      ProtoTcp: begin
        data_offset = at(l4_offset + 12) >> 4;
        if (data_offset < 5 || ip_payload < data_offset * 4) begin
          malformed = 1'b1;
          return;
        end
        cur.desc.dst_port  = at16(l4_offset + 2);
        cur.desc.seq       = at32(l4_offset + 4);
        cur.desc.ack       = at32(l4_offset + 8);
        cur.desc.tcp_flags = at(l4_offset + 13);
        cur.desc.window    = at16(l4_offset + 14);
        set_payload(ip_payload - data_offset * 4);
        if (cur.desc.tcp_flags[TcpSyn]) window_scale(l4_offset + 20, l4_offset + data_offset * 4);
      end
      ProtoUdp: begin
        cur.desc.dst_port = at16(l4_offset + 2);
        set_payload(ip_payload - 8);
      end
      default: begin
        icmp_type = at(l4_offset);
        if ((protocol == ProtoIcmp && (icmp_type == 8'd8 || icmp_type == 8'd0)) ||
            (protocol == ProtoIcmpV6 && (icmp_type == 8'd128 || icmp_type == 8'd129)))
          cur.desc.dst_port = at16(l4_offset + 4);
        set_payload(ip_payload - 8);
      end
    endcase
  endfunction

  // ==========================================================================
  // TCP window scale option
  // ==========================================================================

  function void window_scale(int start, int stop);
    int       position;
    int       count;
    int       length;
    bit [7:0] kind;
    bit [7:0] shift;
    bit       found;

    position = start;
    count    = 0;
    found    = 1'b0;
    while (position < stop && position < ParseDepth && count < 10) begin
      kind = at(position);
      if (kind == 8'd0) break;
      if (kind == 8'd1) begin
        position++;
        count++;
        continue;
      end

      // Length byte past the options: the walk ends, though a design that
      // reads on would see a window scale option here.
      if (position + 1 >= stop || position + 1 >= ParseDepth) begin
        if (kind == 8'd3 && position + 2 < ParseDepth) cur.wscale_open = 1'b1;
        break;
      end
      length = at(position + 1);
      if (length < 2) break;

      // An option that runs past the data offset is not taken, though a
      // design that reads on would see it.
      if (kind == 8'd3 && length == 3 && position + 2 < ParseDepth && position + 3 > stop) begin
        cur.wscale_open = 1'b1;
      end else if (kind == 8'd3 && length == 3 && position + 2 < ParseDepth) begin
        shift = at(position + 2);
        if (shift > 8'd14) shift = 8'd14;
        if (!found) begin
          found                 = 1'b1;
          cur.desc.wscale_valid = 1'b1;
          cur.desc.wscale       = shift[3:0];
        end else if (shift[3:0] != cur.desc.wscale) begin
          cur.wscale_open = 1'b1;
        end
      end
      position += length;
      count++;
    end
  endfunction

endclass
