// ============================================================================
// vfw_tb_parse.svh : reference parse of a frame's first 128 bytes
// ============================================================================

typedef struct {
  vfw_parse_status_e status;
  bit [3:0]          zone;
  bit                outer_valid;
  bit [11:0]         outer_vid;
  bit                inner_valid;
  bit [11:0]         inner_vid;
  bit                ipv6;
  bit [127:0]        src_addr;
  bit [127:0]        dst_addr;
  byte unsigned      protocol;
  bit                l4_valid;
  bit [15:0]         src_port;
  bit [15:0]         dst_port;
  byte unsigned      tcp_flags;
  bit [31:0]         seq;
  bit [31:0]         ack;
  bit [15:0]         window;
  bit                wscale_valid;
  bit [3:0]          wscale;
  int                payload_len;
  vfw_frag_e         frag;
} vfw_tb_desc_t;

class vfw_parse_model;
  byte unsigned b[$];
  int           n;
  bit           known;

  // Zone map of one port, as the registers hold it
  static function bit [3:0] zone_of(vfw_tb_desc_t d, vfw_zone_map_t map);
    if (!d.outer_valid) return map.untagged_zone;
    for (int i = 0; i < VlanMapEntries; i++)
      if (map.entries[i].valid && map.entries[i].vid == d.outer_vid) return map.entries[i].zone;
    return map.default_zone;
  endfunction

  function int get8(int pos);
    return int'(b[pos]);
  endfunction

  function int get16(int pos);
    return {b[pos], b[pos+1]};
  endfunction

  function bit [31:0] get32(int pos);
    return {b[pos], b[pos+1], b[pos+2], b[pos+3]};
  endfunction

  // Check that bytes [start, start + count) can be read. Returns the status
  // that a header there would cause, or PARSE_OK.
  function vfw_parse_status_e reach(int start, int count);
    if (known && start + count > n) return PARSE_MALFORMED;
    if (!known && start + count > ParseDepth) return PARSE_TOO_DEEP;
    return PARSE_OK;
  endfunction

  function vfw_tb_desc_t parse(vfw_frame f, vfw_zone_map_t map);
    vfw_tb_desc_t d;
    int           l3;
    int           ethertype;
    d = '{status: PARSE_OK, frag: FRAG_NONE, default: 0};
    d.status = PARSE_OK;
    d.frag   = FRAG_NONE;
    b        = f.bytes;
    n        = b.size();
    known    = (n <= ParseDepth);

    // L2 tags
    ethertype = get16(12);
    l3 = 14;
    if (ethertype == 16'h8100 || ethertype == 16'h88A8) begin
      d.outer_valid = 1;
      d.outer_vid   = 12'(get16(14));
      ethertype     = get16(16);
      l3            = 18;
      if (ethertype == 16'h8100 || ethertype == 16'h88A8) begin
        d.inner_valid = 1;
        d.inner_vid   = 12'(get16(18));
        ethertype     = get16(20);
        l3            = 22;
      end
    end
    d.zone = zone_of(d, map);

    if (ethertype == 16'h0800) parse_ipv4(d, l3);
    else if (ethertype == 16'h86DD) parse_ipv6(d, l3);
    else d.status = PARSE_NON_IP;
    return d;
  endfunction

  // ==========================================================================
  // IPv4
  // ==========================================================================

  function void parse_ipv4(ref vfw_tb_desc_t d, input int o);
    int header;
    int total;
    int offset;
    bit more;
    vfw_parse_status_e st;
    st = reach(o, 20);
    if (st != PARSE_OK) begin
      d.status = st;
      return;
    end
    header = (get8(o) & 15) * 4;
    total  = get16(o + 2);
    if ((get8(o) >> 4) != 4 || header < 20 || total < header || (known && o + total > n)) begin
      d.status = PARSE_MALFORMED;
      return;
    end
    d.ipv6     = 0;
    d.src_addr = {80'h0, 16'hFFFF, get32(o + 12)};
    d.dst_addr = {80'h0, 16'hFFFF, get32(o + 16)};
    d.protocol = b[o+9];
    offset     = get16(o + 6) & 16'h1fff;
    more       = (get16(o + 6) >> 13) & 1;
    if (offset != 0) begin
      d.frag        = FRAG_NONFIRST;
      d.payload_len = total - header;
      return;
    end
    if (more) d.frag = FRAG_FIRST;
    st = reach(o, header);
    if (st != PARSE_OK) begin
      d.status = st;
      return;
    end
    parse_l4(d, o + header, total - header);
  endfunction

  // ==========================================================================
  // IPv6
  // ==========================================================================

  function void parse_ipv6(ref vfw_tb_desc_t d, input int o);
    int  payload;
    int  next;
    int  pos;
    int  ext_total;
    int  length;
    bit  first;
    int  offset;
    vfw_parse_status_e st;

    d.ipv6 = 1;
    st = reach(o, 40);
    if (st != PARSE_OK) begin
      d.status = st;
      return;
    end
    payload = get16(o + 4);
    if ((get8(o) >> 4) != 6 || payload == 0 || (known && o + 40 + payload > n)) begin
      d.status = PARSE_MALFORMED;
      return;
    end
    for (int i = 0; i < 16; i++) begin
      d.src_addr[8*(15-i)+:8] = b[o+8+i];
      d.dst_addr[8*(15-i)+:8] = b[o+24+i];
    end

    next      = b[o+6];
    pos       = o + 40;
    ext_total = 0;
    first     = 1;
    forever begin
      if (next == 0 && !first) begin
        d.status = PARSE_MALFORMED;
        return;
      end
      if (next != 0 && next != 43 && next != 60 && next != 44) break;

      // Length byte first, when it can be read
      if (next == 44) length = 8;
      else begin
        st = reach(pos, 2);
        if (st != PARSE_OK) begin
          d.status = st;
          return;
        end
        length = (get8(pos + 1) + 1) * 8;
      end
      if (ext_total + length > payload) begin
        d.status = PARSE_MALFORMED;
        return;
      end
      st = reach(pos, length);
      if (st != PARSE_OK) begin
        d.status = st;
        return;
      end

      if (next == 44) begin
        offset = get16(pos + 2) >> 3;
        if (offset != 0) begin
          d.frag        = FRAG_NONFIRST;
          d.protocol    = b[pos];
          d.payload_len = payload - ext_total - length;
          return;
        end
        if (get16(pos + 2) & 1) d.frag = FRAG_FIRST;
      end
      next = b[pos];
      pos += length;
      ext_total += length;
      first = 0;
    end
    d.protocol = byte'(next);
    parse_l4(d, pos, payload - ext_total);
  endfunction

  // ==========================================================================
  // L4
  // ==========================================================================

  function void parse_l4(ref vfw_tb_desc_t d, input int o, input int ip_payload);
    int need;
    int offset;
    vfw_parse_status_e st;
    d.protocol = d.protocol;
    case (d.protocol)
      ProtoTcp:                need = 20;
      ProtoUdp, ProtoIcmp, ProtoIcmpV6: need = 8;
      default:                 need = 0;
    endcase
    if (need == 0) begin
      d.payload_len = ip_payload;
      return;
    end
    if (ip_payload < need) begin
      d.status = PARSE_MALFORMED;
      return;
    end
    st = reach(o, need);
    if (st != PARSE_OK) begin
      d.status = st;
      return;
    end
    d.l4_valid = 1;
    case (d.protocol)
      ProtoTcp: begin
        offset = get8(o + 12) >> 4;
        if (offset < 5 || ip_payload - offset * 4 < 0) begin
          d.status = PARSE_MALFORMED;
          return;
        end
        d.src_port    = 16'(get16(o));
        d.dst_port    = 16'(get16(o + 2));
        d.seq         = get32(o + 4);
        d.ack         = get32(o + 8);
        d.tcp_flags   = b[o+13];
        d.window      = 16'(get16(o + 14));
        d.payload_len = ip_payload - offset * 4;
        if (d.tcp_flags[TcpSyn]) find_wscale(d, o + 20, o + offset * 4);
      end
      ProtoUdp: begin
        d.src_port    = 16'(get16(o));
        d.dst_port    = 16'(get16(o + 2));
        d.payload_len = ip_payload - 8;
      end
      default: begin
        int kind = get8(o);
        bit echo;
        d.src_port = {b[o], b[o+1]};
        if (d.protocol == ProtoIcmp) echo = (kind == 8 || kind == 0);
        else echo = (kind == 128 || kind == 129);
        d.dst_port    = echo ? 16'(get16(o + 4)) : 16'h0;
        d.payload_len = ip_payload - 8;
      end
    endcase
  endfunction

  function void find_wscale(ref vfw_tb_desc_t d, input int start, input int stop);
    int pos = start;
    int limit = (stop < ParseDepth) ? stop : ParseDepth;
    if (known && limit > n) limit = n;
    for (int count = 0; count < 10; count++) begin
      int kind;
      int length;
      if (pos >= limit) return;
      kind = get8(pos);
      if (kind == 0) return;
      if (kind == 1) begin
        pos++;
        continue;
      end
      if (pos + 1 >= limit) return;
      length = get8(pos + 1);
      if (length < 2) return;
      if (kind == 3 && length == 3 && pos + 3 <= limit) begin
        d.wscale_valid = 1;
        d.wscale       = (get8(pos + 2) > 14) ? 4'd14 : 4'(get8(pos + 2));
        return;
      end
      pos += length;
    end
  endfunction
endclass
