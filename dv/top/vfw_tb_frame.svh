// ============================================================================
// vfw_tb_frame.svh : frame container and packet builder
// ============================================================================

// ============================================================================
// Frame as carried on a stream (no FCS)
// ============================================================================

class vfw_frame;
  byte unsigned bytes[$];
  bit           error;
  int           port;
  int           id;
  int           min_period;
  longint       first_cycle;
  string        label;

  function int length();
    return bytes.size();
  endfunction

  function int beats();
    return (bytes.size() + 31) / 32;
  endfunction

  function vfw_frame copy();
    vfw_frame other = new();
    other.bytes       = bytes;
    other.error       = error;
    other.port        = port;
    other.id          = id;
    other.min_period  = min_period;
    other.first_cycle = first_cycle;
    other.label       = label;
    return other;
  endfunction

  function bit same_bytes(vfw_frame other);
    if (other.bytes.size() != bytes.size()) return 0;
    foreach (bytes[i]) if (bytes[i] != other.bytes[i]) return 0;
    return 1;
  endfunction

  // Beat k as tdata/tkeep/tlast
  function void beat(int k, output logic [255:0] data, output logic [31:0] keep,
                     output logic last);
    data = '0;
    keep = '0;
    for (int i = 0; i < 32; i++) begin
      int pos = k * 32 + i;
      if (pos < bytes.size()) begin
        data[8*i+:8] = bytes[pos];
        keep[i]      = 1'b1;
      end
    end
    last = (k == beats() - 1);
  endfunction

  function string describe();
    return $sformatf("frame %0d port %0d len %0d err %0d %s", id, port, bytes.size(), error,
                     label);
  endfunction
endclass

// ============================================================================
// Header description
// ============================================================================

typedef enum int {
  L3_NONE,
  L3_IPV4,
  L3_IPV6
} vfw_l3_e;

typedef struct {
  byte unsigned kind;
  int           length;
  int           frag_offset;
  bit           frag_more;
} vfw_ext_t;

class vfw_packet;
  // L2
  bit [47:0]    dmac        = 48'h02_00_00_00_00_01;
  bit [47:0]    smac        = 48'h02_00_00_00_00_02;
  int           tags        = 0;
  bit [15:0]    tag_tpid[3] = '{16'h8100, 16'h8100, 16'h8100};
  bit [11:0]    tag_vid[3]  = '{12'd0, 12'd0, 12'd0};
  bit [15:0]    ethertype   = 16'h0800;
  vfw_l3_e      l3          = L3_IPV4;

  // IP, addresses held right-aligned for IPv4
  bit [127:0]   src_addr    = 128'h0a00_0001;
  bit [127:0]   dst_addr    = 128'h0a00_0002;
  int           ip_version  = -1;
  byte unsigned protocol    = 8'd17;
  int           ihl         = 5;
  int           frag_offset = 0;
  bit           more_frags  = 0;
  bit [15:0]    ident       = 16'h1234;
  int           length_adjust = 0;
  int           length_force  = -1;
  vfw_ext_t     ext[$];

  // L4
  bit [15:0]    src_port    = 16'd1024;
  bit [15:0]    dst_port    = 16'd80;
  bit [31:0]    seq         = 0;
  bit [31:0]    ack         = 0;
  byte unsigned tcp_flags   = 8'h10;
  bit [15:0]    window      = 16'hffff;
  int           data_offset = -1;
  byte unsigned tcp_options[$];
  byte unsigned icmp_type   = 8'd8;
  byte unsigned icmp_code   = 8'd0;
  bit [15:0]    icmp_id     = 16'h0001;

  // Sizing
  int           payload     = -1;
  int           frame_len   = 60;
  int           pad_extra   = 0;
  int           truncate_to = 0;

  function void add_ext(byte unsigned kind, int length = 8, int frag_offset = 0,
                        bit frag_more = 0);
    vfw_ext_t e;
    e.kind        = kind;
    e.length      = length;
    e.frag_offset = frag_offset;
    e.frag_more   = frag_more;
    ext.push_back(e);
  endfunction

  function void set_wscale(int shift, int leading_nops = 0);
    tcp_options.delete();
    repeat (leading_nops) tcp_options.push_back(8'd1);
    tcp_options.push_back(8'd3);
    tcp_options.push_back(8'd3);
    tcp_options.push_back(shift[7:0]);
  endfunction

  function int l2_bytes();
    return 14 + 4 * tags;
  endfunction

  function int l4_header_bytes();
    case (protocol)
      8'd6: begin
        int opt = (tcp_options.size() + 3) / 4 * 4;
        return 20 + opt;
      end
      8'd17, 8'd1, 8'd58: return 8;
      default: return 0;
    endcase
  endfunction

  function int l3_header_bytes();
    int total;
    if (l3 == L3_IPV4) return ihl * 4;
    if (l3 == L3_IPV6) begin
      total = 40;
      foreach (ext[i]) total += ext[i].length;
      return total;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Assembly
  // ==========================================================================

  function vfw_frame build(int port = 0);
    vfw_frame     f = new();
    byte unsigned l4[$];
    byte unsigned ip[$];
    int           headers;
    int           body;
    bit           is_l4_parsed;

    f.port = port;
    is_l4_parsed = (l3 != L3_NONE) && !(l3 == L3_IPV4 && frag_offset != 0);
    if (l3 == L3_IPV6) foreach (ext[i]) if (ext[i].kind == 44 && ext[i].frag_offset != 0)
      is_l4_parsed = 0;

    headers = l2_bytes() + l3_header_bytes() + (is_l4_parsed ? l4_header_bytes() : 0);
    body = payload;
    if (body < 0) body = (frame_len > headers) ? frame_len - headers : 0;

    // L4 header and payload
    if (is_l4_parsed) build_l4(l4, body);
    repeat (body) l4.push_back($urandom_range(0, 255));

    // L3
    if (l3 == L3_IPV4) build_ipv4(ip, l4.size());
    else if (l3 == L3_IPV6) build_ipv6(ip, l4.size());

    // L2
    for (int i = 5; i >= 0; i--) f.bytes.push_back(dmac[8*i+:8]);
    for (int i = 5; i >= 0; i--) f.bytes.push_back(smac[8*i+:8]);
    for (int t = 0; t < tags; t++) begin
      f.bytes.push_back(tag_tpid[t][15:8]);
      f.bytes.push_back(tag_tpid[t][7:0]);
      f.bytes.push_back({4'h0, tag_vid[t][11:8]});
      f.bytes.push_back(tag_vid[t][7:0]);
    end
    if (l3 == L3_IPV4) ethertype = 16'h0800;
    if (l3 == L3_IPV6) ethertype = 16'h86DD;
    f.bytes.push_back(ethertype[15:8]);
    f.bytes.push_back(ethertype[7:0]);
    foreach (ip[i]) f.bytes.push_back(ip[i]);
    foreach (l4[i]) f.bytes.push_back(l4[i]);

    // Padding, then truncation
    while (f.bytes.size() < frame_len) f.bytes.push_back(8'h00);
    repeat (pad_extra) f.bytes.push_back(8'h00);
    if (truncate_to > 0) while (f.bytes.size() > truncate_to) void'(f.bytes.pop_back());
    return f;
  endfunction

  function void build_l4(ref byte unsigned l4[$], input int body);
    case (protocol)
      8'd6: begin
        int offset = (data_offset >= 0) ? data_offset : l4_header_bytes() / 4;
        push16(l4, src_port);
        push16(l4, dst_port);
        push32(l4, seq);
        push32(l4, ack);
        l4.push_back({offset[3:0], 4'h0});
        l4.push_back(tcp_flags);
        push16(l4, window);
        push16(l4, 16'h0000);
        push16(l4, 16'h0000);
        foreach (tcp_options[i]) l4.push_back(tcp_options[i]);
        while (l4.size() % 4 != 0) l4.push_back(8'h00);
      end
      8'd17: begin
        push16(l4, src_port);
        push16(l4, dst_port);
        push16(l4, 16'(8 + body));
        push16(l4, 16'h0000);
      end
      8'd1, 8'd58: begin
        l4.push_back(icmp_type);
        l4.push_back(icmp_code);
        push16(l4, 16'h0000);
        push16(l4, icmp_id);
        push16(l4, 16'h0001);
      end
      default: ;
    endcase
  endfunction

  function void build_ipv4(ref byte unsigned ip[$], input int l4_size);
    int        total = ihl * 4 + l4_size + length_adjust;
    int        version = (ip_version >= 0) ? ip_version : 4;
    bit [15:0] frag = {1'b0, 1'b0, more_frags, 13'(frag_offset)};
    bit [31:0] sum;
    if (length_force >= 0) total = length_force;
    ip.push_back({4'(version), 4'(ihl)});
    ip.push_back(8'h00);
    push16(ip, 16'(total));
    push16(ip, ident);
    push16(ip, frag);
    ip.push_back(8'd64);
    ip.push_back(protocol);
    push16(ip, 16'h0000);
    push32(ip, src_addr[31:0]);
    push32(ip, dst_addr[31:0]);
    while (ip.size() < ihl * 4) ip.push_back(8'h01);

    // Header checksum for realism only; the engine does not check it
    sum = 0;
    for (int i = 0; i < ihl * 4; i += 2) sum += {ip[i], ip[i+1]};
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    sum = ~sum;
    ip[10] = sum[15:8];
    ip[11] = sum[7:0];
  endfunction

  function void build_ipv6(ref byte unsigned ip[$], input int l4_size);
    int version = (ip_version >= 0) ? ip_version : 6;
    int plen;
    byte unsigned first_next;
    plen = l3_header_bytes() - 40 + l4_size + length_adjust;
    if (length_force >= 0) plen = length_force;
    first_next = (ext.size() > 0) ? ext[0].kind : protocol;
    ip.push_back({4'(version), 4'h0});
    ip.push_back(8'h00);
    push16(ip, 16'h0000);
    push16(ip, 16'(plen));
    ip.push_back(first_next);
    ip.push_back(8'd64);
    for (int i = 15; i >= 0; i--) ip.push_back(src_addr[8*i+:8]);
    for (int i = 15; i >= 0; i--) ip.push_back(dst_addr[8*i+:8]);
    foreach (ext[k]) begin
      byte unsigned next = (k + 1 < ext.size()) ? ext[k+1].kind : protocol;
      if (ext[k].kind == 44) begin
        bit [15:0] offset_field = {13'(ext[k].frag_offset), 2'b00, ext[k].frag_more};
        ip.push_back(next);
        ip.push_back(8'h00);
        push16(ip, offset_field);
        push32(ip, 32'hcafe_0001);
      end else begin
        ip.push_back(next);
        ip.push_back(8'(ext[k].length / 8 - 1));
        for (int i = 2; i < ext[k].length; i++) ip.push_back(i == 2 ? 8'h01 : 8'h00);
      end
    end
  endfunction

  static function void push16(ref byte unsigned q[$], input bit [15:0] value);
    q.push_back(value[15:8]);
    q.push_back(value[7:0]);
  endfunction

  static function void push32(ref byte unsigned q[$], input bit [31:0] value);
    push16(q, value[31:16]);
    push16(q, value[15:0]);
  endfunction
endclass
