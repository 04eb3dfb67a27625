// ============================================================================
// vfw_parser_frame.svh : frame builder for parser stimulus
// ============================================================================

localparam bit [15:0] EthIpv4 = 16'h0800;
localparam bit [15:0] EthIpv6 = 16'h86DD;
localparam bit [15:0] EthArp  = 16'h0806;
localparam bit [15:0] TagC    = 16'h8100;
localparam bit [15:0] TagS    = 16'h88A8;

localparam bit [7:0] ExtHopByHop  = 8'd0;
localparam bit [7:0] ExtRouting   = 8'd43;
localparam bit [7:0] ExtFragment  = 8'd44;
localparam bit [7:0] ExtDestOpts  = 8'd60;

class vfw_frame_builder;

  // L2
  int unsigned tags;
  bit [15:0]   tpid[3];
  bit [15:0]   tci[3];
  bit [15:0]   ethertype;

  // IP
  bit [3:0]    version;
  int unsigned ihl;
  bit [12:0]   frag_offset;
  bit          more_frags;
  bit          dont_frag;
  bit          reserved_flag;
  bit [7:0]    tos;
  bit [15:0]   ident;
  bit [7:0]    ttl;
  bit [19:0]   flow_label;
  bit          bad_checksum;
  bit [47:0]   dst_mac;
  bit [47:0]   src_mac;
  bit [7:0]    protocol;
  int          length_delta;
  bit          length_forced;
  int          length_value;
  bit [127:0]  src_addr;
  bit [127:0]  dst_addr;
  bit [7:0]    ipv4_options[$];

  // IPv6 extension chain
  bit [7:0]    ext_type[$];
  bit [7:0]    ext_len[$];
  bit [12:0]   ext_offset[$];
  bit          ext_more[$];

  // L4
  int          l4_cut;
  bit [15:0]   src_port;
  bit [15:0]   dst_port;
  bit [31:0]   seq;
  bit [31:0]   ack;
  bit [7:0]    tcp_flags;
  bit [15:0]   window;
  int          data_offset;
  bit [7:0]    tcp_options[$];
  bit [7:0]    icmp_type;
  bit [7:0]    icmp_code;
  bit [15:0]   icmp_id;

  // Size
  int unsigned payload_bytes;
  int unsigned frame_min;
  int          frame_cut;

  function new();
    tags          = 0;
    tpid[0]       = TagC;
    tpid[1]       = TagC;
    tpid[2]       = TagC;
    tci[0]        = 16'h0010;
    tci[1]        = 16'h0020;
    tci[2]        = 16'h0030;
    ethertype     = EthIpv4;
    version       = 4'd4;
    ihl           = 5;
    frag_offset   = '0;
    more_frags    = 1'b0;
    dont_frag     = 1'b0;
    reserved_flag = 1'b0;
    tos           = 8'h00;
    ident         = 16'h1c46;
    ttl           = 8'd64;
    flow_label    = 20'h01234;
    bad_checksum  = 1'b0;
    dst_mac       = 48'h02_03_04_05_06_07;
    src_mac       = 48'h10_11_12_13_14_15;
    protocol      = ProtoUdp;
    length_delta  = 0;
    length_forced = 1'b0;
    length_value  = 0;
    src_addr      = 128'h2001_0db8_0000_0001_0000_0000_0a01_0203;
    dst_addr      = 128'h2001_0db8_0000_0002_0000_0000_c0a8_0105;
    l4_cut        = -1;
    src_port      = 16'd40000;
    dst_port      = 16'd53;
    seq           = 32'h1234_5678;
    ack           = 32'h9abc_def0;
    tcp_flags     = 8'h10;
    window        = 16'hfaf0;
    data_offset   = -1;
    icmp_type     = 8'd8;
    icmp_code     = 8'd0;
    icmp_id       = 16'h4242;
    payload_bytes = 16;
    frame_min     = 60;
    frame_cut     = -1;
  endfunction

  // ==========================================================================
  // Chain helpers
  // ==========================================================================

  function void add_ext(bit [7:0] kind, bit [7:0] length = 0);
    ext_type.push_back(kind);
    ext_len.push_back(length);
    ext_offset.push_back('0);
    ext_more.push_back(1'b0);
  endfunction

  function void add_fragment(bit [12:0] offset, bit more);
    ext_type.push_back(ExtFragment);
    ext_len.push_back(8'd0);
    ext_offset.push_back(offset);
    ext_more.push_back(more);
  endfunction

  function int ext_bytes();
    int total;
    total = 0;
    foreach (ext_type[i]) total += (ext_type[i] == ExtFragment) ? 8 : (ext_len[i] + 1) * 8;
    return total;
  endfunction

  function void set_tag(int index, bit [15:0] kind, bit [11:0] vid, bit [3:0] top = 0);
    tpid[index] = kind;
    tci[index]  = {top, vid};
  endfunction

  function int l3_offset();
    return 14 + 4 * tags;
  endfunction

  // Offset of the L4 header in the built frame
  function int l4_offset();
    if (ethertype == EthIpv6) return l3_offset() + 40 + ext_bytes();
    return l3_offset() + ihl * 4;
  endfunction

  // ==========================================================================
  // Headers
  // ==========================================================================

  function vfw_bytes_t l4_header();
    vfw_bytes_t bytes;
    int         offset_words;
    case (protocol)
      ProtoTcp: begin
        offset_words = (data_offset >= 0) ? data_offset : 5 + (tcp_options.size() + 3) / 4;
        push16(bytes, src_port);
        push16(bytes, dst_port);
        push32(bytes, seq);
        push32(bytes, ack);
        bytes.push_back(8'(offset_words << 4));
        bytes.push_back(tcp_flags);
        push16(bytes, window);
        push16(bytes, 16'h0000);
        push16(bytes, 16'h0000);
        foreach (tcp_options[i]) bytes.push_back(tcp_options[i]);
        while (bytes.size() < offset_words * 4) bytes.push_back(8'h00);
      end
      ProtoUdp: begin
        push16(bytes, src_port);
        push16(bytes, dst_port);
        push16(bytes, 16'(8 + payload_bytes));
        push16(bytes, 16'h0000);
      end
      ProtoIcmp, ProtoIcmpV6: begin
        bytes.push_back(icmp_type);
        bytes.push_back(icmp_code);
        push16(bytes, 16'h0000);
        push16(bytes, icmp_id);
        push16(bytes, 16'h0001);
      end
      default: ;
    endcase
    if (l4_cut >= 0) while (bytes.size() > l4_cut) void'(bytes.pop_back());
    return bytes;
  endfunction

  function vfw_bytes_t ipv4_header(int upper_bytes);
    vfw_bytes_t bytes;
    int         total;
    bit [31:0]  sum;
    total = length_forced ? length_value : ihl * 4 + upper_bytes + length_delta;
    bytes.push_back({version, 4'(ihl)});
    bytes.push_back(tos);
    push16(bytes, 16'(total));
    push16(bytes, ident);
    push16(bytes, {reserved_flag, dont_frag, more_frags, frag_offset});
    bytes.push_back(ttl);
    bytes.push_back(protocol);
    push16(bytes, 16'h0000);
    push32(bytes, src_addr[31:0]);
    push32(bytes, dst_addr[31:0]);
    for (int i = 0; i < int'(ihl) * 4 - 20; i++)
      bytes.push_back(i < ipv4_options.size() ? ipv4_options[i] : 8'h01);

    // Header checksum, for realism only
    sum = 0;
    for (int i = 0; i + 1 < bytes.size(); i += 2) sum += {bytes[i], bytes[i+1]};
    sum = (sum & 32'hFFFF) + (sum >> 16);
    sum = (sum & 32'hFFFF) + (sum >> 16);
    bytes[10] = ~sum[15:8];
    bytes[11] = ~sum[7:0] ^ {7'd0, bad_checksum};
    return bytes;
  endfunction

  function vfw_bytes_t ipv6_header(int upper_bytes);
    vfw_bytes_t bytes;
    int         payload;
    bit [7:0]   next;
    int         size;
    payload = length_forced ? length_value : ext_bytes() + upper_bytes + length_delta;
    bytes.push_back({version, tos[7:4]});
    bytes.push_back({tos[3:0], flow_label[19:16]});
    push16(bytes, flow_label[15:0]);
    push16(bytes, 16'(payload));
    bytes.push_back(ext_type.size() > 0 ? ext_type[0] : protocol);
    bytes.push_back(ttl);
    for (int i = 15; i >= 0; i--) bytes.push_back(src_addr[8*i+:8]);
    for (int i = 15; i >= 0; i--) bytes.push_back(dst_addr[8*i+:8]);

    foreach (ext_type[i]) begin
      next = (i + 1 < ext_type.size()) ? ext_type[i+1] : protocol;
      bytes.push_back(next);
      if (ext_type[i] == ExtFragment) begin
        bytes.push_back(8'h00);
        push16(bytes, {ext_offset[i], 2'b00, ext_more[i]});
        push32(bytes, 32'hcafe_0000 + i);
      end else begin
        size = (ext_len[i] + 1) * 8;
        bytes.push_back(ext_len[i]);
        // PadN filling, content does not matter to the parse
        for (int k = 2; k < size; k++) bytes.push_back(k == 2 ? 8'h01 : 8'(k - 4));
      end
    end
    return bytes;
  endfunction

  // ==========================================================================
  // Frame
  // ==========================================================================

  function vfw_bytes_t build();
    vfw_bytes_t frame;
    vfw_bytes_t upper;
    vfw_bytes_t l3;

    for (int i = 5; i >= 0; i--) frame.push_back(dst_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) frame.push_back(src_mac[8*i+:8]);
    for (int t = 0; t < int'(tags); t++) begin
      push16(frame, tpid[t]);
      push16(frame, tci[t]);
    end
    push16(frame, ethertype);

    if (ethertype == EthIpv4 || ethertype == EthIpv6) begin
      upper = l4_header();
      if (l4_cut < 0) for (int i = 0; i < int'(payload_bytes); i++) upper.push_back(8'($urandom));
      l3 = (ethertype == EthIpv4) ? ipv4_header(upper.size()) : ipv6_header(upper.size());
      foreach (l3[i]) frame.push_back(l3[i]);
      foreach (upper[i]) frame.push_back(upper[i]);
    end else begin
      for (int i = 0; i < int'(payload_bytes); i++) frame.push_back(8'($urandom));
    end

    // Ethernet padding
    while (frame.size() < frame_min || frame.size() < 60) frame.push_back(8'h00);
    if (frame_cut >= 0) while (frame.size() > frame_cut) void'(frame.pop_back());
    return frame;
  endfunction

  static function void push16(ref vfw_bytes_t bytes, input bit [15:0] value);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  static function void push32(ref vfw_bytes_t bytes, input bit [31:0] value);
    push16(bytes, value[31:16]);
    push16(bytes, value[15:0]);
  endfunction

endclass
