// ============================================================================
// vfw_lookup_key.sv : key normalization, keyed hashes and segment prep
// ============================================================================

module vfw_lookup_key
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  vfw_cfg_t    CFG      = VfwCfgDefault,
    parameter  type         desc_t   = vfw_desc_t,
    parameter  type         req_t    = vfw_lookup_req_t,
    parameter  type         search_t = vfw_acl_search_t,
    localparam int unsigned Stages   = 4
) (
    input logic clk,
    input logic rst_n,

    input logic          in_valid,
    input desc_t         in_desc,
    input logic          in_generation,
    input vfw_zone_cfg_t in_zone,

    input logic [3:0][31:0] hash_key,

    output logic    search_valid,
    output search_t search,

    output logic                      out_valid,
    output req_t                      out_req,
    output logic [TrackerTagBits-1:0] out_tag
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Rows = CFG.buckets / Banks;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned EndpointBits = AddrBits + L4PortBits;
  localparam int unsigned Words = (EndpointBits + 31) / 32;

  typedef logic [Words*32-1:0] endpoint_t;
  typedef logic [Words-1:0][31:0] words_t;

  function automatic logic [31:0] rotl(input logic [31:0] value, input int unsigned amount);
    return (value << amount) | (value >> (32 - amount));
  endfunction

  // Sum of two words as two halves, the upper one formed for either carry.
  // Synthesis of the whole engine built a plain 32-bit sum here as one
  // ripple chain, which took the clock period, and the halves bound the
  // chain to 16 bits.
  function automatic logic [31:0] split_sum(input logic [31:0] left, input logic [31:0] right);
    logic [16:0] low;
    logic [15:0] high;
    logic [15:0] high_carried;
    low          = {1'b0, left[15:0]} + {1'b0, right[15:0]};
    high         = left[31:16] + right[31:16];
    high_carried = left[31:16] + right[31:16] + 16'd1;
    return {low[16] ? high_carried : high, low[15:0]};
  endfunction

  // Ports of the source and destination endpoints. An echo reply gives its
  // source, the responder, the identifier and its destination, the
  // requester, the request type and the reply's own code.
  function automatic logic [1:0][L4PortBits-1:0] key_ports(
      input logic [7:0] protocol, input logic [L4PortBits-1:0] source,
      input logic [L4PortBits-1:0] destination, input logic reply);
    return reply ? {destination, echo_request_type(protocol), source[7:0]} : {source, destination};
  endfunction

  // ==========================================================================
  // Stage 1: symmetric terms and endpoint compare
  // ==========================================================================

  // The hash input is the sum and the difference-free xor of the two
  // endpoints word by word, so both directions hash alike without waiting
  // for the normalization.
  endpoint_t src_endpoint;
  endpoint_t dst_endpoint;
  words_t    src_words;
  words_t    dst_words;

  // ICMP order. A sweeper lock enters as a frame from its key's lower
  // endpoint, which is never an echo reply, because an echo key's lower port
  // holds the request type.
  logic                  icmp;
  logic                  reply;
  logic [L4PortBits-1:0] sum_src_port;

  assign icmp  = icmp_protocol(in_desc.protocol);
  assign reply = echo_reply(in_desc.protocol, in_desc.src_port, in_desc.frag == FRAG_NONFIRST);

  // A reply's type byte becomes the request type, but its ports stay in
  // place. Trading the ports between the endpoints changes neither their
  // sum nor their xor, and leaving them keeps the trade off the lock path.
  assign sum_src_port = reply ? {echo_request_type(in_desc.protocol), in_desc.src_port[7:0]}
                              : in_desc.src_port;
  assign src_endpoint = endpoint_t'({in_desc.src_addr, sum_src_port});
  assign dst_endpoint = endpoint_t'({in_desc.dst_addr, in_desc.dst_port});
  assign src_words    = src_endpoint;
  assign dst_words    = dst_endpoint;

  logic                      s1_valid_q;
  desc_t                     s1_desc_q;
  logic                      s1_icmp_q;
  logic                      s1_reply_q;
  logic                      s1_generation_q;
  vfw_zone_cfg_t             s1_zone_q;
  words_t                    s1_sum_q;
  words_t                    s1_mix_q;
  logic          [Words-1:0] s1_less_q;
  logic          [Words-1:0] s1_equal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  // Data registers of every stage load in each cycle, without an enable,
  // because the valid bits alone mark a lookup
  always_ff @(posedge clk) begin
    s1_desc_q       <= in_desc;
    s1_icmp_q       <= icmp;
    s1_reply_q      <= reply;
    s1_generation_q <= in_generation;
    s1_zone_q       <= in_zone;
    for (int w = 0; w < Words; w++) begin
      s1_sum_q[w]   <= split_sum(src_words[w], dst_words[w]);
      s1_mix_q[w]   <= src_words[w] ^ dst_words[w];
      s1_less_q[w]  <= src_words[w] < dst_words[w];
      s1_equal_q[w] <= src_words[w] == dst_words[w];
    end
  end

  // Boundary search on every lookup, tagged with the frame handle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_valid <= 1'b0;
    end else begin
      search_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    search            <= '0;
    search.src_port   <= in_desc.src_port;
    search.dst_port   <= in_desc.dst_port;
    search.generation <= in_generation;
    search.tag        <= AclTagBits'(in_desc.handle);
  end

  // ==========================================================================
  // Stage 2: normalization and keyed first round
  // ==========================================================================

  // The source is the lower endpoint when it compares below the destination
  // from the top word down, or equal to it. Of an ICMP frame it is the lower
  // endpoint unless the frame is an echo reply, whatever the compare.
  logic                       src_lower;
  logic [1:0][L4PortBits-1:0] s1_ports;
  endpoint_t                  s1_src_endpoint;
  endpoint_t                  s1_dst_endpoint;

  always_comb begin
    src_lower = 1'b1;
    for (int w = 0; w < Words; w++) begin
      if (!s1_equal_q[w]) begin
        src_lower = s1_less_q[w];
      end
    end
    if (s1_icmp_q) begin
      src_lower = !s1_reply_q;
    end
  end

  assign s1_ports        = key_ports(s1_desc_q.protocol, s1_desc_q.src_port, s1_desc_q.dst_port,
                                     s1_reply_q);
  assign s1_src_endpoint = endpoint_t'({s1_desc_q.src_addr, s1_ports[1]});
  assign s1_dst_endpoint = endpoint_t'({s1_desc_q.dst_addr, s1_ports[0]});

  logic [1:0][Words-1:0][31:0] round;
  logic [1:0][     31:0]       meta;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < Words; w++) begin
        round[h][w] = split_sum(s1_sum_q[w] ^ hash_key[(w+2*h)%4],
                                rotl(s1_mix_q[w] ^ hash_key[(w+2*h+1)%4], 7 + 2 * h));
      end
      meta[h] = {s1_desc_q.protocol, 3'd0, s1_desc_q.ipv6, 16'h5a17, s1_desc_q.zone}
          ^ hash_key[(3*h+1)%4];
    end
  end

  logic                                 s2_valid_q;
  desc_t                                s2_desc_q;
  logic                                 s2_reply_q;
  logic                                 s2_generation_q;
  vfw_zone_cfg_t                        s2_zone_q;
  logic                                 s2_upper_q;
  logic          [1:0][Words-1:0][31:0] s2_round_q;
  logic          [1:0][     31:0]       s2_meta_q;
  words_t                               s2_lower_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_desc_q       <= s1_desc_q;
    s2_reply_q      <= s1_reply_q;
    s2_generation_q <= s1_generation_q;
    s2_zone_q       <= s1_zone_q;
    s2_upper_q      <= !src_lower;
    s2_round_q      <= round;
    s2_meta_q       <= meta;
    s2_lower_q      <= src_lower ? s1_src_endpoint : s1_dst_endpoint;
  end

  // ==========================================================================
  // Stage 3: fold
  // ==========================================================================

  // The rounds take the endpoints only as their word-wise sum and xor, which
  // two keys share when they swap bits or words between their endpoints.
  // A keyed term of the lower endpoint tells such keys apart. A changed bit
  // always moves one bit of it, and two more that depend on the hash key,
  // and the word rotations differ between the hashes, so that no set of
  // swapped bits leaves both hashes unchanged under every hash key.
  logic [1:0][Words-1:0][31:0] lower_term;
  logic [1:0][     31:0]       fold;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int w = 0; w < Words; w++) begin
        lower_term[h][w] = rotl(s2_lower_q[w], 11) ^
            ((s2_lower_q[w] ^ hash_key[(w+h+2)%4]) &
             (rotl(s2_lower_q[w], 1 + 2 * h) ^ hash_key[(w+3*h+1)%4]));
      end
      fold[h] = s2_meta_q[h];
      for (int w = 0; w < Words; w++) begin
        fold[h] ^= rotl(s2_round_q[h][w], 6 * w + 3 * h + 1) ^
            rotl(lower_term[h][w], ((5 + 6 * h) * w + 7 * h + 2) % 32);
      end
    end
  end

  logic                              s3_valid_q;
  desc_t                             s3_desc_q;
  logic                              s3_reply_q;
  logic                              s3_generation_q;
  vfw_zone_cfg_t                     s3_zone_q;
  logic                              s3_upper_q;
  logic          [1:0][HashBits-1:0] s3_fold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_desc_q       <= s2_desc_q;
    s3_reply_q      <= s2_reply_q;
    s3_generation_q <= s2_generation_q;
    s3_zone_q       <= s2_zone_q;
    s3_upper_q      <= s2_upper_q;
    s3_fold_q       <= fold;
  end

  // Segment terms run beside the last two stages
  vfw_tcp_seg_t  seg;
  logic          prep_valid;
  vfw_tcp_prep_t prep;
  logic          prep_tag;

  always_comb begin
    seg              = '0;
    seg.tcp          = s2_desc_q.protocol == ProtoTcp;
    seg.upper        = s2_upper_q;
    seg.flags        = s2_desc_q.tcp_flags;
    seg.seq          = s2_desc_q.seq;
    seg.ack          = s2_desc_q.ack;
    seg.window       = s2_desc_q.window;
    seg.wscale_valid = s2_desc_q.wscale_valid;
    seg.wscale       = s2_desc_q.wscale;
    seg.payload_len  = s2_desc_q.payload_len;
  end

  vfw_tcp_prep #(
      .seg_t (vfw_tcp_seg_t),
      .prep_t(vfw_tcp_prep_t),
      .tag_t (logic)
  ) u_prep (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_valid_q),
      .in_seg   (seg),
      .in_tag   (1'b0),
      .out_valid(prep_valid),
      .out_seg  (prep),
      .out_tag  (prep_tag)
  );

  // ==========================================================================
  // Stage 4: final round, key and request
  // ==========================================================================

  logic [1:0][HashBits-1:0] hash;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      hash[h] = split_sum(s3_fold_q[h], rotl(s3_fold_q[h], 13 + 4 * h) ^ hash_key[(h+2)%4]);
    end
  end

  // Tracker tag from the upper halves of both hashes, which the bucket
  // choice leaves unused
  localparam int unsigned TagHalf = TrackerTagBits / 2;

  logic [TrackerTagBits-1:0] tag;

  always_comb begin
    tag = {hash[0][HashBits-1-:TagHalf], hash[1][HashBits-1-:TagHalf]};
  end

  vfw_key_t                   key;
  vfw_acl_key_t               acl_key;
  logic [1:0][L4PortBits-1:0] s3_ports;

  assign s3_ports = key_ports(s3_desc_q.protocol, s3_desc_q.src_port, s3_desc_q.dst_port,
                              s3_reply_q);

  always_comb begin
    key                                    = '0;
    key.zone                               = s3_desc_q.zone;
    key.protocol                           = s3_desc_q.protocol;
    key.ipv6                               = s3_desc_q.ipv6;
    key.lower_addr                         = s3_upper_q ? s3_desc_q.dst_addr : s3_desc_q.src_addr;
    key.upper_addr                         = s3_upper_q ? s3_desc_q.src_addr : s3_desc_q.dst_addr;
    key.lower_port                         = s3_upper_q ? s3_ports[0] : s3_ports[1];
    key.upper_port                         = s3_upper_q ? s3_ports[1] : s3_ports[0];

    acl_key                                = '0;
    acl_key.ternary.zone                   = s3_desc_q.zone;
    acl_key.ternary.protocol               = s3_desc_q.protocol;
    acl_key.ternary.src_addr               = s3_desc_q.src_addr;
    acl_key.ternary.dst_addr               = s3_desc_q.dst_addr;
    acl_key.ternary.flags[AclFlagIpv6]     = s3_desc_q.ipv6;
    acl_key.ternary.flags[AclFlagFirst]    = s3_desc_q.frag == FRAG_FIRST;
    acl_key.ternary.flags[AclFlagNonFirst] = s3_desc_q.frag == FRAG_NONFIRST;
    acl_key.src_port                       = s3_desc_q.src_port;
    acl_key.dst_port                       = s3_desc_q.dst_port;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s3_valid_q;
    end
  end

  req_t req_q;

  always_ff @(posedge clk) begin
    req_q.handle          <= s3_desc_q.handle;
    req_q.key             <= key;
    req_q.upper           <= s3_upper_q;
    req_q.acl_key         <= acl_key;
    req_q.rec.bank1       <= {1'b0, hash[0][1:0]};
    req_q.rec.row1        <= BucketRowBits'(hash[0][2+:RowBits]);
    req_q.rec.bank2       <= {1'b1, hash[1][1:0]};
    req_q.rec.row2        <= BucketRowBits'(hash[1][2+:RowBits]);
    req_q.rec.generation  <= s3_generation_q;
    req_q.rec.stateless   <= s3_zone_q.mode == ZONE_STATELESS;
    req_q.rec.fragment    <= s3_desc_q.frag == FRAG_NONFIRST;
    req_q.rec.zone        <= s3_desc_q.zone;
    req_q.rec.no_match    <= s3_zone_q.no_match_action;
    req_q.rec.zone_mirror <= s3_zone_q.mirror;
    req_q.rec.seg         <= '0;
  end

  always_ff @(posedge clk) begin
    out_tag <= tag;
  end

  // The prep output lands in the same cycle as the stage 4 registers
  always_comb begin
    out_req         = req_q;
    out_req.rec.seg = prep;
  end

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // VLANs are consumed by the zone lookup, the parse status by intake, and
  // the hash bits between the row and the tag are spare.
  logic unused_fields;

  assign unused_fields = ^{s3_desc_q.vlan_outer, s3_desc_q.vlan_inner, s3_desc_q.status,
                           s3_desc_q.l4_valid, s3_zone_q.non_ip_action, s3_zone_q.mode,
                           s3_desc_q.tcp_flags, s3_desc_q.seq, s3_desc_q.ack, s3_desc_q.window,
                           s3_desc_q.wscale_valid, s3_desc_q.wscale, s3_desc_q.payload_len,
                           hash[0][HashBits-TagHalf-1:2+RowBits],
                           hash[1][HashBits-TagHalf-1:2+RowBits],
                           s1_zone_q.non_ip_action, prep_tag};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_prep_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) prep_valid == out_valid)
  else $error("key: segment prep out of step with the key stages");

  a_rows_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> 32'(out_req.rec.row1) < Rows && 32'(out_req.rec.row2) < Rows)
  else $error("key: bucket row beyond the table");

  initial begin
    assert (Stages == 4 && PrepStages == 2)
    else $error("key: prep must take the last two of the four stages");
  end
`endif

endmodule
