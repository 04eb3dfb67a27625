// ============================================================================
// tb_lookup_key.sv : bucket choice of the lookup key stage
// ============================================================================

module tb_lookup_key;

  import vfw_pkg::*;
  import vfw_acl_pkg::*;
  import vfw_lookup_pkg::*;

  localparam vfw_cfg_t Cfg = VfwCfgFull;
  localparam int unsigned Keys = 200;
  localparam int unsigned Variants = 5;
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned EchoHosts = 48;

  // Bucket choices of one hash: four banks of Cfg.buckets / Banks rows
  localparam int unsigned Choices = 4 * (Cfg.buckets / Banks);

  // A hash that spreads every key field leaves both buckets unchanged when
  // one field changes with a chance of 1 / Choices^2 per key. At most 5% of
  // the keys may keep both buckets, which such a hash never comes near.
  localparam int unsigned KeptLimit = Keys / 20;

  typedef enum int unsigned {
    VARIANT_BASE,
    VARIANT_REVERSED,
    VARIANT_ZONE,
    VARIANT_PROTOCOL,
    VARIANT_SWAPPED
  } variant_e;

  typedef struct packed {
    logic [BankBits-1:0]      bank1;
    logic [BucketRowBits-1:0] row1;
    logic [BankBits-1:0]      bank2;
    logic [BucketRowBits-1:0] row2;
    logic [TrackerTagBits-1:0] tag;
  } buckets_t;

  // ==========================================================================
  // Clock, reset, DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                  in_valid;
  vfw_desc_t             in_desc;
  vfw_zone_cfg_t         in_zone;
  logic [3:0][31:0]      hash_key;
  logic                  search_valid;
  vfw_acl_search_t       search;
  logic                  out_valid;
  vfw_lookup_req_t       out_req;
  vfw_tag_t              out_tag;

  vfw_lookup_key #(
      .CFG     (Cfg),
      .desc_t  (vfw_desc_t),
      .req_t   (vfw_lookup_req_t),
      .search_t(vfw_acl_search_t)
  ) u_key (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_desc      (in_desc),
      .in_generation(1'b0),
      .in_zone      (in_zone),
      .hash_key     (hash_key),
      .search_valid (search_valid),
      .search       (search),
      .out_valid    (out_valid),
      .out_req      (out_req),
      .out_tag      (out_tag)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("test-lookup_key: %s", what);
    end
  endfunction

  // Results in the order the requests leave
  buckets_t        results[$];
  vfw_lookup_req_t requests[$];

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      requests.push_back(out_req);
      results.push_back('{
          bank1: out_req.rec.bank1,
          row1: out_req.rec.row1,
          bank2: out_req.rec.bank2,
          row2: out_req.rec.row2,
          tag: out_tag
      });
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [AddrBits-1:0] v4(logic [31:0] address);
    return {80'd0, 16'hFFFF, address};
  endfunction

  function automatic vfw_desc_t variant(vfw_desc_t base, variant_e kind);
    vfw_desc_t d;
    d = base;
    unique case (kind)
      VARIANT_REVERSED: begin
        d.src_addr = base.dst_addr;
        d.dst_addr = base.src_addr;
        d.src_port = base.dst_port;
        d.dst_port = base.src_port;
      end
      VARIANT_ZONE: d.zone = base.zone ^ ZoneBits'($urandom_range(Zones - 1, 1));
      VARIANT_PROTOCOL: d.protocol = base.protocol ^ 8'($urandom_range(255, 1));
      // Ports swapped between the endpoints, which leaves their word-wise
      // sum and xor as they were
      VARIANT_SWAPPED: begin
        d.src_port = base.dst_port;
        d.dst_port = base.src_port;
      end
      default: ;
    endcase
    return d;
  endfunction

  // ==========================================================================
  // Key model
  // ==========================================================================

  // Section 7.1. ICMP and ICMPv6 keys do not compare their endpoints. An
  // echo reply's destination, the requester, is lower with {request type,
  // the reply's code} and its source upper with the identifier. Every other
  // ICMP frame, a non-first fragment among them, has its source lower with
  // its own ports. Other protocols order their endpoints by compare.
  function automatic bit [7:0] request_type(bit [7:0] protocol);
    return (protocol == ProtoIcmpV6) ? 8'd128 : 8'd8;
  endfunction

  function automatic bit echo_reply(vfw_desc_t d);
    return d.frag != FRAG_NONFIRST
        && ((d.protocol == ProtoIcmp && d.src_port[15:8] == 8'd0)
            || (d.protocol == ProtoIcmpV6 && d.src_port[15:8] == 8'd129));
  endfunction

  function automatic vfw_key_t model_key(vfw_desc_t d, output bit upper);
    vfw_key_t   key;
    bit [143:0] src;
    bit [143:0] dst;
    key          = '0;
    key.zone     = d.zone;
    key.protocol = d.protocol;
    key.ipv6     = d.ipv6;
    src          = {d.src_addr, d.src_port};
    dst          = {d.dst_addr, d.dst_port};
    if (d.protocol inside {ProtoIcmp, ProtoIcmpV6}) begin
      upper = echo_reply(d);
      if (upper) begin
        src = {d.src_addr, d.dst_port};
        dst = {d.dst_addr, request_type(d.protocol), d.src_port[7:0]};
      end
    end else begin
      upper = src > dst;
    end
    {key.lower_addr, key.lower_port} = upper ? dst : src;
    {key.upper_addr, key.upper_port} = upper ? src : dst;
    return key;
  endfunction

  // A sweeper lock's descriptor: the key as a frame from its lower endpoint
  function automatic vfw_desc_t lock_desc(vfw_key_t key);
    vfw_desc_t d;
    d          = '0;
    d.status   = PARSE_OK;
    d.zone     = key.zone;
    d.ipv6     = key.ipv6;
    d.protocol = key.protocol;
    d.l4_valid = 1'b1;
    d.src_addr = key.lower_addr;
    d.dst_addr = key.upper_addr;
    d.src_port = key.lower_port;
    d.dst_port = key.upper_port;
    return d;
  endfunction

  // ==========================================================================
  // ICMP keys
  // ==========================================================================

  // Frames sent back to back, then the same keys as sweeper locks, with the
  // requests they left in order
  task automatic send_frames(vfw_desc_t frames[$], output vfw_lookup_req_t out[$],
                             output buckets_t placed[$], output vfw_lookup_req_t locks[$],
                             output buckets_t locked[$]);
    bit unused_upper;
    results.delete();
    requests.delete();
    foreach (frames[k]) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_desc  = frames[k];
    end
    foreach (frames[k]) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_desc  = lock_desc(model_key(frames[k], unused_upper));
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    out    = {};
    placed = {};
    locks  = {};
    locked = {};
    check(requests.size() == 2 * frames.size(), $sformatf(
          "%0d results for %0d ICMP frames and locks", requests.size(), 2 * frames.size()));
    if (requests.size() != 2 * frames.size()) return;
    foreach (frames[k]) begin
      out.push_back(requests[k]);
      placed.push_back(results[k]);
      locks.push_back(requests[frames.size()+k]);
      locked.push_back(results[frames.size()+k]);
    end
  endtask

  function automatic vfw_desc_t icmp_frame(bit [7:0] protocol, bit ipv6, bit [AddrBits-1:0] src,
                                           bit [AddrBits-1:0] dst, bit [15:0] type_code,
                                           bit [15:0] ident);
    vfw_desc_t d;
    d          = '0;
    d.status   = PARSE_OK;
    d.zone     = ZoneBits'($urandom_range(Zones - 1));
    d.ipv6     = ipv6;
    d.protocol = protocol;
    d.l4_valid = 1'b1;
    d.src_addr = src;
    d.dst_addr = dst;
    d.src_port = type_code;
    d.dst_port = ident;
    return d;
  endfunction

  // For each pair of hosts A and B, ICMP (protocol 1) or ICMPv6 (58) on
  // either IP version, the frames of the following table. Every frame's key
  // and direction must be the model's, and its ACL key must keep its own
  // ports. A request and its reply with the same code share one key,
  // buckets and tag, with the request lower. Every other pair of frames has
  // keys and tags of its own. Each key sent back as a sweeper lock must give
  // the same key, buckets and tag as its frame.
  typedef enum int unsigned {
    ICMP_REQUEST,        // A to B, identifier X, code 0
    ICMP_REPLY,          // B to A, identifier X, code 0
    ICMP_CODED_REQUEST,  // A to B, identifier X, code 1 or more
    ICMP_CODED_REPLY,    // B to A, identifier X, that code
    ICMP_OTHER_ASKS,     // B to A request, identifier X, code 0
    ICMP_MESSAGE,        // A to B, {type, code}
    ICMP_OTHER_TYPE,     // A to B, another type, same code
    ICMP_OTHER_CODE,     // A to B, same type, another code
    ICMP_OTHER_SENDER,   // B to A, same {type, code}
    ICMP_ZERO,           // A to B, zero ports
    ICMP_ZERO_BACK       // B to A, zero ports
  } icmp_case_e;

  localparam int unsigned IcmpCases = 11;

  // The frame whose key a case shares
  function automatic icmp_case_e key_owner(icmp_case_e c);
    unique case (c)
      ICMP_REPLY:       return ICMP_REQUEST;
      ICMP_CODED_REPLY: return ICMP_CODED_REQUEST;
      default:          return c;
    endcase
  endfunction

  task automatic echo_cases();
    bit [15:0] identifiers[4] = '{16'h0000, 16'h0800, 16'h8000, 16'hFFFF};
    bit [7:0]  v4_types[4] = '{8'd3, 8'd5, 8'd11, 8'd13};
    bit [7:0]  v6_types[4] = '{8'd1, 8'd2, 8'd135, 8'd137};
    vfw_desc_t frames[$];
    vfw_lookup_req_t out[$];
    vfw_lookup_req_t locks[$];
    buckets_t  placed[$];
    buckets_t  locked[$];
    int        lower_zero;

    for (int h = 0; h < EchoHosts; h++) begin
      bit [7:0]          protocol;
      bit                ipv6;
      bit [AddrBits-1:0] a;
      bit [AddrBits-1:0] b;
      bit [15:0]         ident;
      bit [7:0]          reply_type;
      bit [7:0]          echo_code;
      bit [7:0]          kind;
      bit [7:0]          code;
      int                pick;
      vfw_desc_t         zero;
      protocol     = (h % 2) ? ProtoIcmpV6 : ProtoIcmp;
      ipv6         = (h % 4) >= 2;
      a            = ipv6 ? {$urandom, $urandom, $urandom, $urandom} : v4($urandom);
      b            = ipv6 ? {$urandom, $urandom, $urandom, $urandom} : v4($urandom);
      // A few pairs share the address top word, or differ in the last bit
      if (h % 8 == 5) b = a ^ 128'd1;
      ident        = (h < 16) ? identifiers[h % 4] : 16'($urandom);
      reply_type   = (protocol == ProtoIcmpV6) ? 8'd129 : 8'd0;
      echo_code    = (h < 16) ? 8'd1 : 8'($urandom_range(1, 255));
      pick         = $urandom_range(3);
      kind         = (protocol == ProtoIcmpV6) ? v6_types[pick] : v4_types[pick];
      code         = 8'($urandom_range(1, 3));
      frames.push_back(icmp_frame(protocol, ipv6, a, b, {request_type(protocol), 8'd0}, ident));
      frames.push_back(icmp_frame(protocol, ipv6, b, a, {reply_type, 8'd0}, ident));
      frames.push_back(icmp_frame(protocol, ipv6, a, b, {request_type(protocol), echo_code},
                                  ident));
      frames.push_back(icmp_frame(protocol, ipv6, b, a, {reply_type, echo_code}, ident));
      frames.push_back(icmp_frame(protocol, ipv6, b, a, {request_type(protocol), 8'd0}, ident));
      frames.push_back(icmp_frame(protocol, ipv6, a, b, {kind, code}, 16'h0000));
      frames.push_back(icmp_frame(protocol, ipv6, a, b,
                                  {(protocol == ProtoIcmpV6) ? v6_types[(pick+1)%4]
                                                             : v4_types[(pick+1)%4], code},
                                  16'h0000));
      frames.push_back(icmp_frame(protocol, ipv6, a, b, {kind, code ^ 8'h04}, 16'h0000));
      frames.push_back(icmp_frame(protocol, ipv6, b, a, {kind, code}, 16'h0000));
      // Zero ports are ICMPv6 type 0 code 0, and in ICMP a non-first
      // fragment, which carries no header
      for (int back = 0; back < 2; back++) begin
        zero = icmp_frame(protocol, ipv6, back ? b : a, back ? a : b, 16'h0000, 16'h0000);
        if (protocol == ProtoIcmp) begin
          zero.frag     = FRAG_NONFIRST;
          zero.l4_valid = 1'b0;
        end
        frames.push_back(zero);
      end
      // One zone per pair, as a zone change is a key change of its own
      for (int c = 1; c < IcmpCases; c++) frames[h*IcmpCases+c].zone = frames[h*IcmpCases].zone;
    end

    send_frames(frames, out, placed, locks, locked);
    if (out.size() != frames.size()) return;

    lower_zero = 0;
    foreach (frames[k]) begin
      vfw_key_t want;
      bit       upper;
      want = model_key(frames[k], upper);
      check(out[k].key == want && out[k].upper == upper, $sformatf(
            "ICMP frame %0d (%0h/%h): key %h upper %0d, expected %h upper %0d", k,
            frames[k].protocol, frames[k].src_port, out[k].key, out[k].upper, want, upper));
      check(out[k].acl_key.src_port == frames[k].src_port
              && out[k].acl_key.dst_port == frames[k].dst_port, $sformatf(
            "ICMP frame %0d: ACL ports %h/%h, frame ports %h/%h", k, out[k].acl_key.src_port,
            out[k].acl_key.dst_port, frames[k].src_port, frames[k].dst_port));
      // A non-first fragment is never cached, so its key never comes back
      // as a lock
      if (frames[k].frag != FRAG_NONFIRST) begin
        check(locks[k].key == want && locked[k] == placed[k], $sformatf(
              "ICMP frame %0d: as a lock key %h in %h, as a frame %h in %h", k, locks[k].key,
              locked[k], want, placed[k]));
        if (want.lower_port == 16'h0000) lower_zero++;
      end
    end
    check(lower_zero > 0, "no ICMP lock had a lower port of zero");

    for (int h = 0; h < EchoHosts; h++) begin
      int base;
      base = h * IcmpCases;
      for (int c = ICMP_REPLY; c < IcmpCases; c++) begin
        for (int e = 0; e < c; e++) begin
          string names;
          names = $sformatf("pair %0d: %s and %s, keys %h and %h, in %h and %h, upper %0d and %0d",
                            h, icmp_case_e'(c).name(), icmp_case_e'(e).name(), out[base+c].key,
                            out[base+e].key, placed[base+c], placed[base+e], out[base+c].upper,
                            out[base+e].upper);
          if (key_owner(icmp_case_e'(c)) == icmp_case_e'(e)) begin
            check(out[base+c].key == out[base+e].key && placed[base+c] == placed[base+e]
                    && out[base+c].upper && !out[base+e].upper, {names, ", expected one key"});
          // Keys of their own, and so tags of their own but by a 2^-32 chance
          end else if (key_owner(icmp_case_e'(e)) == icmp_case_e'(e)) begin
            check(out[base+c].key != out[base+e].key && placed[base+c].tag != placed[base+e].tag,
                  {names, ", expected keys and tags of their own"});
          end
        end
      end
    end
  endtask

  initial begin
    vfw_desc_t bases[Keys];
    int        seed;
    int        kept_zone;
    int        kept_protocol;
    int        kept_swapped;
    string     field;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("FIELD=%s", field)) field = "zone";
    check(field inside {"zone", "protocol"}, {"unknown key field ", field});
    void'($urandom(seed));
    passed   = 0;
    failed   = 0;
    in_valid = 1'b0;
    in_desc  = '0;
    in_zone  = '{
        mode: ZONE_STATEFUL,
        non_ip_action: ACT_DROP,
        no_match_action: ACT_DROP,
        mirror: 1'b0
    };
    hash_key = {32'h1234_5678, 32'h9abc_def0, 32'h0f1e_2d3c, 32'h4b5a_6978};

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Random IPv4 keys of every protocol kind, each with its variants
    foreach (bases[k]) begin
      vfw_desc_t d;
      d          = '0;
      d.status   = PARSE_OK;
      d.zone     = ZoneBits'($urandom_range(Zones - 1));
      d.protocol = ($urandom_range(3) == 0) ? 8'($urandom()) : ($urandom_range(1) ? ProtoTcp : ProtoUdp);
      // ICMP keys are checked apart, because their endpoints are not
      // ordered by compare
      if (d.protocol inside {ProtoIcmp, ProtoIcmpV6}) d.protocol = ProtoUdp;
      d.l4_valid = 1'b1;
      d.src_addr = v4($urandom());
      d.dst_addr = v4($urandom());
      d.src_port = 16'($urandom());
      d.dst_port = 16'($urandom());
      bases[k]   = d;
    end

    foreach (bases[k]) begin
      for (int v = 0; v < Variants; v++) begin
        @(negedge clk);
        in_valid = 1'b1;
        in_desc  = variant(bases[k], variant_e'(v));
        in_desc.handle = '{port: 1'(k % 2), index: WindowBits'(v)};
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);

    check(results.size() == Keys * Variants, $sformatf(
          "%0d results for %0d requests", results.size(), Keys * Variants));

    // Both directions share their buckets; a changed zone or protocol moves
    // at least one of them
    kept_zone     = 0;
    kept_protocol = 0;
    kept_swapped  = 0;
    if (results.size() == Keys * Variants) begin
      for (int k = 0; k < Keys; k++) begin
        buckets_t base;
        base = results[k*Variants+VARIANT_BASE];
        check(results[k*Variants+VARIANT_REVERSED] == base, $sformatf(
              "key %0d: reversed direction in buckets %h, forward in %h", k,
              results[k*Variants+VARIANT_REVERSED], base));
        if (results[k*Variants+VARIANT_ZONE] == base) kept_zone++;
        if (results[k*Variants+VARIANT_PROTOCOL] == base) kept_protocol++;
        if (results[k*Variants+VARIANT_SWAPPED].tag == base.tag
            || results[k*Variants+VARIANT_SWAPPED] == base)
          kept_swapped++;
      end
    end
    $display("keys whose buckets stayed with a changed zone: %0d of %0d", kept_zone, Keys);
    $display("keys whose buckets stayed with a changed protocol: %0d of %0d", kept_protocol, Keys);
    $display("keys whose tracker tag or buckets stayed with swapped ports: %0d of %0d",
             kept_swapped, Keys);
    check(kept_swapped <= KeptLimit, $sformatf(
          "%0d of %0d keys kept their tag or both buckets with swapped ports, limit %0d",
          kept_swapped, Keys, KeptLimit));
    if (field == "zone") begin
      check(kept_zone <= KeptLimit, $sformatf(
            "%0d of %0d keys kept both buckets with a changed zone, limit %0d", kept_zone, Keys,
            KeptLimit));
    end else begin
      check(kept_protocol <= KeptLimit, $sformatf(
            "%0d of %0d keys kept both buckets with a changed protocol, limit %0d", kept_protocol,
            Keys, KeptLimit));
    end

    echo_cases();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) begin
      $display("PASS: test-lookup_key");
    end else begin
      $error("FAIL: test-lookup_key");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test-lookup_key did not finish in %0d cycles", WatchdogCycles);
  end

endmodule
