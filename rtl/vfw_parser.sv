// ============================================================================
// vfw_parser.sv : header parser and descriptor builder
// ============================================================================

module vfw_parser
  import vfw_pkg::*;
  import vfw_parser_pkg::*;
#(
    parameter vfw_cfg_t CFG    = VfwCfgFull,
    parameter bit       PORT   = 1'b0,
    parameter type      desc_t = vfw_desc_t
) (
    input logic clk,
    input logic rst_n,

    input logic        rx_valid,
    input logic        rx_sof,
    input vfw_beat_t   rx_beat,
    input vfw_handle_t rx_handle,

    input vfw_zone_map_t zone_map,

    output logic  desc_valid,
    output desc_t desc
);

  // ==========================================================================
  // Pipeline ages
  // ==========================================================================

  // Every frame moves through a fixed schedule counted in cycles from its
  // first beat (age 0), and its descriptor leaves at age Latency. Registers
  // that are loaded once per frame hold for two cycles, because frames are
  // at least two beats apart.
  localparam int unsigned Latency = 12;
  localparam int unsigned RawFirst = 22;
  localparam int unsigned RawBytes = ParseDepth - RawFirst;
  localparam int unsigned HeadBytes = 18;
  localparam int unsigned HeadFirst = 14;

  logic             start;
  logic [Latency:1] age_q;
  logic [      3:1] alive_q;
  logic             beat_ends;

  assign start     = rx_valid && rx_sof;
  assign beat_ends = !rx_valid || rx_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= '0;
      alive_q <= '0;
    end else begin
      age_q      <= {age_q[Latency-1:1], start};
      alive_q[1] <= start && !beat_ends;
      alive_q[2] <= alive_q[1] && !beat_ends;
      alive_q[3] <= alive_q[2] && !beat_ends;
    end
  end

  // ==========================================================================
  // Input bytes
  // ==========================================================================

  logic [BeatBytes-1:0][7:0] beat_bytes;
  logic [          5:0]      beat_count;
  logic [BeatBytes-1:0][7:0] frame_bytes[1:3];

  always_comb begin
    for (int i = 0; i < BeatBytes; i++) begin
      beat_bytes[i] = rx_beat.data[8*i+:8] & {8{rx_beat.keep[i]}};
    end
  end

  assign beat_count = 6'($countones(rx_beat.keep));

  // Beats after the frame's last one belong to the next frame and read as zero
  always_comb begin
    for (int a = 1; a <= 3; a++) begin
      frame_bytes[a] = alive_q[a] ? beat_bytes : '0;
    end
  end

  // ==========================================================================
  // Frame information carried by age
  // ==========================================================================

  typedef vfw_parse_info_t info_t;

  info_t info   [2:Latency-1];
  info_t info_next[1:Latency-2];

  // An age that follows one which only passes the information on reads the
  // copy of that age, which then has to hold for two cycles
  localparam logic [Latency-1:0] SharedAges = Latency'((1 << 6) | (1 << 8) | (1 << 11));

  for (genvar a = 2; a < Latency; a++) begin : g_info
    if (SharedAges[a]) begin : g_shared
      assign info[a] = info[a-1];
    end else if (a + 1 < Latency && SharedAges[a+1]) begin : g_held
      info_t stored_q;

      always_ff @(posedge clk) begin
        if (age_q[a-1]) begin
          stored_q <= info_next[a-1];
        end
      end

      assign info[a] = stored_q;
    end else begin : g_stored
      info_t stored_q;

      always_ff @(posedge clk) begin
        stored_q <= info_next[a-1];
      end

      assign info[a] = stored_q;
    end
  end

  // ==========================================================================
  // Age 0: link layer
  // ==========================================================================

  // Network header start
  function automatic logic [5:0] l3_offset_of(logic [1:0] offset_select);
    return 6'd14 + {2'b00, offset_select, 2'b00};
  endfunction

  vfw_handle_t                      handle_q;
  vfw_vlan_t                        vlan_outer_q;
  vfw_vlan_t                        vlan_inner_q;
  logic                             ipv4_q;
  logic                             ipv6_q;
  logic        [          1:0]      offset_select_q;
  logic        [HeadBytes-1:0][7:0] head_bytes_q;
  logic                             length_known_q;
  logic        [          7:0]      frame_length_q;
  logic        [ ZoneBits-1:0]      zone;

  vfw_parser_link #(
      .HeadFirst(HeadFirst),
      .HeadBytes(HeadBytes)
  ) u_link (
      .clk          (clk),
      .start        (start),
      .beat_ends    (beat_ends),
      .beat_bytes   (beat_bytes),
      .beat_count   (beat_count),
      .rx_handle    (rx_handle),
      .zone_map     (zone_map),
      .handle       (handle_q),
      .vlan_outer   (vlan_outer_q),
      .vlan_inner   (vlan_inner_q),
      .ipv4         (ipv4_q),
      .ipv6         (ipv6_q),
      .offset_select(offset_select_q),
      .head_bytes   (head_bytes_q),
      .length_known (length_known_q),
      .frame_length (frame_length_q),
      .zone         (zone)
  );

  // ==========================================================================
  // Age 1: network header fixed fields
  // ==========================================================================

  // The network header starts at byte 14 + 4 * offset_select, so its first
  // ten bytes are all in the first beat
  localparam int unsigned FixedFieldBytes = 10;

  logic [FixedFieldBytes-1:0][7:0] l3;

  always_comb begin
    case (offset_select_q)
      2'd0:    l3 = head_bytes_q[9:0];
      2'd1:    l3 = head_bytes_q[13:4];
      default: l3 = head_bytes_q[17:8];
    endcase
  end

  always_comb begin
    info_next[1]                  = '0;
    info_next[1].nonip            = !ipv4_q && !ipv6_q;
    info_next[1].ipv6             = ipv6_q;
    info_next[1].offset_select    = offset_select_q;
    info_next[1].length_known     = length_known_q;
    info_next[1].frame_length     = frame_length_q;
    info_next[1].version_bad      = l3[0][7:4] != (ipv6_q ? 4'd6 : 4'd4);
    info_next[1].ihl              = l3[0][3:0];
    info_next[1].ip_length        = ipv6_q ? {l3[4], l3[5]} : {l3[2], l3[3]};
    info_next[1].fragment_nonzero = (l3[6][4:0] != 5'd0) || (l3[7] != 8'd0);
    info_next[1].more_fragments   = l3[6][5];
    info_next[1].protocol         = ipv6_q ? l3[6] : l3[9];
    if (alive_q[1] && beat_ends && !length_known_q) begin
      info_next[1].length_known = 1'b1;
      info_next[1].frame_length = 8'd32 + {2'b00, beat_count};
    end
  end

  // Fields that are final at age 1 move on every other cycle until the
  // descriptor leaves. Each copy is loaded at an odd age and read at the
  // next two, so one copy per two cycles of latency is enough. The
  // addresses join at age 7 from the raw bytes, which are kept until then.
  typedef vfw_parse_early_t early_t;
  typedef vfw_parse_fixed_t fixed_t;

  localparam int unsigned EarlyCopies = 3;
  localparam int unsigned FixedCopies = (Latency - 2 * EarlyCopies) / 2;

  early_t early_new;
  early_t early_q   [EarlyCopies];
  fixed_t fixed_new;
  fixed_t fixed_q   [FixedCopies];

  assign early_new = '{
          handle: handle_q,
          zone: zone,
          vlan_outer: vlan_outer_q,
          vlan_inner: vlan_inner_q,
          ipv6: ipv6_q
      };

  always_ff @(posedge clk) begin
    if (age_q[1]) begin
      early_q[0] <= early_new;
    end
    for (int c = 1; c < EarlyCopies; c++) begin
      if (age_q[2*c+1]) begin
        early_q[c] <= early_q[c-1];
      end
    end
    if (age_q[2*EarlyCopies+1]) begin
      fixed_q[0] <= fixed_new;
    end
    for (int c = 1; c < FixedCopies; c++) begin
      if (age_q[2*(EarlyCopies+c)+1]) begin
        fixed_q[c] <= fixed_q[c-1];
      end
    end
  end

  // ==========================================================================
  // Ages 1 to 3: raw bytes past the Ethernet addresses and type
  // ==========================================================================

  logic [BeatBytes+HeadFirst+HeadBytes-RawFirst-1:0][7:0] raw_beat1_q;
  logic [BeatBytes-1:0][7:0] raw_beat2_q;
  logic [RawBytes-1:0][7:0] raw_all;
  logic [RawBytes-1:0][7:0] raw_hold_q;
  logic [RawBytes-1:0][7:0] raw_select_q;

  assign raw_all = {frame_bytes[3], raw_beat2_q, raw_beat1_q};

  always_ff @(posedge clk) begin
    if (age_q[1]) begin
      raw_beat1_q <= {frame_bytes[1], head_bytes_q[HeadBytes-1:RawFirst-HeadFirst]};
    end
    if (age_q[2]) begin
      raw_beat2_q <= frame_bytes[2];
    end
    if (age_q[3]) begin
      raw_hold_q <= raw_all;
    end
    if (age_q[5]) begin
      raw_select_q <= raw_hold_q;
    end
  end

  // ==========================================================================
  // Age 2: network header checks
  // ==========================================================================

  logic [5:0] header_bytes;
  logic [5:0] l3_offset;

  assign header_bytes = {info[2].ihl, 2'b00};
  assign l3_offset    = l3_offset_of(info[2].offset_select);

  always_comb begin
    info_next[2] = info[2];
    info_next[2].option_start = 8'(l3_offset) + 8'd20
                             + (info[2].ipv6 ? 8'd40 : {2'b00, info[2].ihl, 2'b00});
    if (info[2].ipv6) begin
      info_next[2].malformed = info[2].version_bad || (info[2].ip_length == 16'd0);
      info_next[2].l3_end    = 17'(l3_offset) + 17'd40 + 17'(info[2].ip_length);
    end else begin
      info_next[2].malformed  = info[2].version_bad || (info[2].ihl < 4'd5)
                             || (info[2].ip_length < 16'(header_bytes));
      info_next[2].l3_end = 17'(l3_offset) + 17'(info[2].ip_length);
      info_next[2].ip_payload = 17'(info[2].ip_length) - 17'(header_bytes);
      if (info[2].fragment_nonzero) begin
        info_next[2].frag = FRAG_NONFIRST;
      end else if (info[2].more_fragments) begin
        info_next[2].frag = FRAG_FIRST;
      end
    end
    if (alive_q[2] && beat_ends) begin
      info_next[2].length_known = 1'b1;
      info_next[2].frame_length = 8'd64 + {2'b00, beat_count};
    end
  end

  // ==========================================================================
  // Age 3: frame length settles
  // ==========================================================================

  always_comb begin
    info_next[3] = info[3];
    if (alive_q[3] && beat_ends) begin
      info_next[3].length_known = 1'b1;
      info_next[3].frame_length = 8'd96 + {2'b00, beat_count};
    end
  end

  // ==========================================================================
  // Age 4: network header against the frame length
  // ==========================================================================

  always_comb begin
    info_next[4] = info[4];
    if (info[4].length_known && (info[4].l3_end > 17'(info[4].frame_length))) begin
      info_next[4].malformed = 1'b1;
    end
  end

  // Ages 5 to 7 and 10 pass the information on unchanged, which the shared
  // copies rely on
  for (genvar a = 5; a <= 7; a++) begin : g_pass_walk
    assign info_next[a] = info[a];
  end

  // ==========================================================================
  // Ages 3 to 7: extension header chain
  // ==========================================================================

  logic [         3:0]      mid_word;
  logic                     chain_hop_misplaced;
  logic                     chain_beyond;
  logic                     chain_nonfirst;
  logic                     chain_first;
  logic [         7:0]      chain_next_header;
  logic [         3:0]      chain_word;
  logic [         8:0]      chain_end_word;

  // Words of the chain that lie in the first three beats are read at age 2
  logic [RawBytes-1:0][7:0] raw_early;

  always_comb begin
    raw_early = '0;
    raw_early[2*BeatBytes+HeadFirst+HeadBytes-RawFirst-1:0] = {frame_bytes[2], raw_beat1_q};
  end

  vfw_parser_chain #(
      .RawFirst(RawFirst),
      .RawBytes(RawBytes)
  ) u_chain (
      .clk                (clk),
      .load_early         (age_q[2]),
      .load_first         (age_q[3]),
      .load_second        (age_q[5]),
      .raw_early          (raw_early),
      .early_offset_select(info[2].offset_select),
      .raw                (raw_all),
      .offset_select      (info[3].offset_select),
      .ipv6               (info[3].ipv6),
      .fixed_next_header  (info[3].protocol),
      .mid_word           (mid_word),
      .chain_hop_misplaced(chain_hop_misplaced),
      .chain_beyond       (chain_beyond),
      .chain_nonfirst     (chain_nonfirst),
      .chain_first        (chain_first),
      .chain_next_header  (chain_next_header),
      .chain_word         (chain_word),
      .chain_end_word     (chain_end_word)
  );

  // ==========================================================================
  // Age 7: addresses
  // ==========================================================================

  // The addresses start eight bytes into the network header
  logic [        31:0][7:0] l3_late;
  logic [AddrBits-1:0]      src_addr;
  logic [AddrBits-1:0]      dst_addr;

  always_comb begin
    case (info[7].offset_select)
      2'd0:    l3_late = raw_select_q[31:0];
      2'd1:    l3_late = raw_select_q[35:4];
      default: l3_late = raw_select_q[39:8];
    endcase
  end

  always_comb begin
    src_addr = '0;
    dst_addr = '0;
    if (info[7].ipv6) begin
      for (int i = 0; i < 16; i++) begin
        src_addr[8*(15-i)+:8] = l3_late[i];
        dst_addr[8*(15-i)+:8] = l3_late[16+i];
      end
    end else if (!info[7].nonip) begin
      src_addr = {80'd0, 16'hFFFF, l3_late[4], l3_late[5], l3_late[6], l3_late[7]};
      dst_addr = {80'd0, 16'hFFFF, l3_late[8], l3_late[9], l3_late[10], l3_late[11]};
    end
  end

  assign fixed_new = '{early: early_q[EarlyCopies-1], src_addr: src_addr, dst_addr: dst_addr};

  // ==========================================================================
  // Ages 5 to 10: L4 header and TCP options
  // ==========================================================================

  // L4 starts at byte 4 * l4_word + 2. The word is taken from the chain after
  // its third cycle, when every chain that leaves room for a TCP header is
  // done. A UDP or ICMP header may still follow a longer chain at word 7 or 8
  // after the fixed header, so the first bytes at those two words are kept
  // aside and swapped in at age 8.
  localparam int unsigned LateBytes = 6;
  localparam int unsigned LateFirst = 110 - RawFirst;
  localparam int unsigned LatePadBytes = RawBytes + 16;

  logic [4:0] l4_word;
  logic [7:0] option_start;

  // The option table does not depend on the L4 offset and is built at age 5.
  // The walk starts at age 6, from the chain's word after three cycles.
  assign option_start = info[6].option_start + (info[6].ipv6 ? {1'b0, mid_word, 3'b000} : 8'd0);

  always_comb begin
    if (info[6].ipv6) begin
      l4_word = 5'd13 + {3'd0, info[6].offset_select} + {mid_word, 1'b0};
    end else begin
      l4_word = 5'd3 + {3'd0, info[6].offset_select} + {1'b0, info[6].ihl};
    end
  end

  logic [LatePadBytes-1:0][7:0] raw_select_padded;
  logic [   LateBytes-1:0][7:0] late_head         [2];
  logic [   LateBytes-1:0][7:0] late_head_q       [2];
  logic                         late_select;

  always_comb begin
    raw_select_padded               = '0;
    raw_select_padded[RawBytes-1:0] = raw_select_q;
    for (int w = 0; w < 2; w++) begin
      for (int j = 0; j < LateBytes; j++) begin
        case (info[7].offset_select)
          2'd0:    late_head[w][j] = raw_select_padded[LateFirst+8*w+j];
          2'd1:    late_head[w][j] = raw_select_padded[LateFirst+8*w+4+j];
          default: late_head[w][j] = raw_select_padded[LateFirst+8*w+8+j];
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (age_q[7]) begin
      late_head_q <= late_head;
    end
  end

  assign late_select = info[8].ipv6 && ((chain_word == 4'd7) || (chain_word == 4'd8));

  logic [ 7:0]      early_type;
  logic [ 3:0]      middle_data_offset;
  logic [15:0][7:0] head_late;
  logic             option_found;
  logic [ 6:0]      option_position;
  logic [ 3:0]      option_value;

  vfw_parser_l4 #(
      .RawFirst (RawFirst),
      .RawBytes (RawBytes),
      .LateBytes(LateBytes)
  ) u_l4 (
      .clk               (clk),
      .rst_n             (rst_n),
      .table_first       (age_q[5]),
      .table_second      (age_q[7]),
      .table_third       (age_q[9]),
      .head_first        (age_q[6]),
      .head_second       (age_q[8]),
      .head_third        (age_q[10]),
      .raw_table         (raw_hold_q),
      .raw               (raw_select_q),
      .word              (l4_word),
      .start_position    (option_start),
      .late_select       (late_select),
      .late_head         (late_head_q[chain_word[3]]),
      .early_type        (early_type),
      .middle_data_offset(middle_data_offset),
      .head_late         (head_late),
      .option_found      (option_found),
      .option_position   (option_position),
      .option_value      (option_value)
  );


  // ==========================================================================
  // Age 8: chain result and L4 position
  // ==========================================================================

  logic [11:0] extension_bytes;
  logic [12:0] chain_end;
  logic [ 7:0] final_protocol;
  logic        l4_protocol;
  logic        fragment_stop;

  assign extension_bytes = {chain_end_word, 3'b000};
  assign chain_end = 13'(l3_offset_of(info[8].offset_select)) + 13'd40 + 13'(extension_bytes);
  assign final_protocol = info[8].ipv6 ? chain_next_header : info[8].protocol;
  assign l4_protocol     = (final_protocol == ProtoTcp) || (final_protocol == ProtoUdp)
                         || (final_protocol == ProtoIcmp) || (final_protocol == ProtoIcmpV6);

  always_comb begin
    info_next[8]          = info[8];
    info_next[8].protocol = final_protocol;
    fragment_stop         = info[8].frag == FRAG_NONFIRST;
    if (info[8].ipv6) begin
      fragment_stop = chain_nonfirst;
      info_next[8].frag = chain_nonfirst ? FRAG_NONFIRST : (chain_first ? FRAG_FIRST : FRAG_NONE);
      info_next[8].ip_payload = 17'(info[8].ip_length) - 17'(extension_bytes);
      info_next[8].l4_start = 9'(l3_offset_of(info[8].offset_select)) + 9'd40 +
          {2'b00, chain_word, 3'b000};
      if (chain_hop_misplaced || (chain_beyond && info[8].length_known)
          || (info[8].length_known && (chain_end > 13'(info[8].frame_length)))
          || (17'(extension_bytes) > 17'(info[8].ip_length))) begin
        info_next[8].malformed = 1'b1;
      end
      if (chain_beyond && !info[8].length_known) begin
        info_next[8].too_deep = 1'b1;
      end
    end else begin
      info_next[8].l4_start = 9'(l3_offset_of(info[8].offset_select)) +
          {3'b000, info[8].ihl, 2'b00};
    end
    info_next[8].parse_l4 = l4_protocol && !fragment_stop
                         && !(info[8].ipv6 && (chain_hop_misplaced || chain_beyond));
    info_next[8].tcp = final_protocol == ProtoTcp;
    info_next[8].icmp_echo =
        ((final_protocol == ProtoIcmp) && ((early_type == 8'd8) || (early_type == 8'd0)))
        || ((final_protocol == ProtoIcmpV6)
            && ((early_type == 8'd128) || (early_type == 8'd129)));
  end

  // ==========================================================================
  // Age 9: L4 header checks and payload length
  // ==========================================================================

  logic [ 3:0] data_offset;
  logic [ 5:0] tcp_header_bytes;
  logic [ 5:0] l4_need;
  logic [ 9:0] l4_end;
  logic [16:0] l4_payload;

  assign data_offset      = middle_data_offset;
  assign tcp_header_bytes = {data_offset, 2'b00};
  assign l4_need          = info[9].tcp ? 6'd20 : 6'd8;
  assign l4_end           = 10'(info[9].l4_start) + 10'(l4_need);
  assign l4_payload       = info[9].ip_payload - 17'(info[9].tcp ? tcp_header_bytes : 6'd8);

  always_comb begin
    info_next[9]             = info[9];
    info_next[9].option_end  = info[9].l4_start + 9'(tcp_header_bytes);
    info_next[9].payload_len = info[9].ip_payload[FrameLenBits-1:0];
    if (info[9].parse_l4) begin
      info_next[9].payload_len = l4_payload[FrameLenBits-1:0];
      if (info[9].length_known && (l4_end > 10'(info[9].frame_length))) begin
        info_next[9].malformed = 1'b1;
      end
      if (l4_end > 10'(ParseDepth)) begin
        if (info[9].length_known) begin
          info_next[9].malformed = 1'b1;
        end else begin
          info_next[9].too_deep = 1'b1;
        end
      end
      if (info[9].ip_payload[16] || (info[9].ip_payload < 17'(l4_need))) begin
        info_next[9].malformed = 1'b1;
      end
      if (info[9].tcp && (l4_end <= 10'(ParseDepth))
          && ((data_offset < 4'd5) || l4_payload[16])) begin
        info_next[9].malformed = 1'b1;
      end
    end
  end

  for (genvar a = 10; a <= Latency - 2; a++) begin : g_pass_options
    assign info_next[a] = info[a];
  end

  // ==========================================================================
  // Age 11: descriptor
  // ==========================================================================

  localparam int unsigned Final = Latency - 1;

  vfw_parser_desc #(
      .info_t (info_t),
      .fixed_t(fixed_t),
      .desc_t (desc_t)
  ) u_desc (
      .clk            (clk),
      .load           (age_q[Final]),
      .last           (info[Final]),
      .fixed          (fixed_q[FixedCopies-1]),
      .head_late      (head_late),
      .option_found   (option_found),
      .option_position(option_position),
      .option_value   (option_value),
      .desc           (desc)
  );

  // Held low through reset, including a reset that is already low at power
  // up, before the first clock edge has cleared the ages
  assign desc_valid = age_q[Latency] && rst_n;

  // Not needed: the error flag, the IPv4 service and TTL bytes, and payload
  // length bits past the descriptor width
  logic unused_bits;

  assign unused_bits = ^{rx_beat.error, l3[1], l3[8], l4_payload[15:FrameLenBits]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_sof_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rx_sof |-> rx_valid)
  else $error("rx_sof without rx_valid");

  a_sof_port :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> rx_handle.port == PORT)
  else $error("frame handle names the other port");

  a_handle_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> 32'(rx_handle.index) < CFG.window_depth)
  else $error("frame handle beyond the reorder window");

  a_sof_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start)
  else $error("frames closer than two beats");

  a_sof_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> alive_q == '0)
  else $error("first beat while a frame is still arriving");

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) (alive_q != '0) |-> rx_valid && !rx_sof)
  else $error("gap or first beat inside a frame");

  a_two_beats :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !rx_beat.last)
  else $error("frame of one beat");

  a_desc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |=> !desc_valid)
  else $error("descriptors on consecutive cycles");

  a_desc_latency :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##Latency desc_valid)
  else $error("no descriptor at the fixed latency");

  a_desc_known :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid |-> !$isunknown(desc.status))
  else $error("descriptor status unknown");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rx_valid, desc_valid}))
  else $error("valid unknown");
`endif

endmodule
