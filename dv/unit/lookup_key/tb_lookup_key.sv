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
  localparam int unsigned EchoPairs = 40;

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

  initial begin
    vfw_desc_t bases[Keys];
    int        seed;
    int        kept_zone;
    int        kept_protocol;
    int        kept_swapped;
    string     field;
    vfw_desc_t echoes[$];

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
      // ICMP keys do not swap their ports with the direction, and are
      // checked as echo pairs below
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

    // Echo requests and their replies, ICMP and ICMPv6: one key and one
    // pair of buckets, with the identifier as both ports, while the ACL key
    // keeps each frame's {type, code} as its source port (sections 3.2 and
    // 7.1)
    results.delete();
    requests.delete();
    for (int k = 0; k < EchoPairs; k++) begin
      vfw_desc_t request;
      vfw_desc_t reply;
      bit        v6;
      v6               = k % 2;
      request          = bases[k];
      request.protocol = v6 ? ProtoIcmpV6 : ProtoIcmp;
      request.ipv6     = v6;
      request.src_port = v6 ? 16'h8000 : 16'h0800;
      request.dst_port = 16'($urandom());
      reply            = request;
      reply.src_addr   = request.dst_addr;
      reply.dst_addr   = request.src_addr;
      reply.src_port   = v6 ? 16'h8100 : 16'h0000;
      @(negedge clk);
      in_valid = 1'b1;
      in_desc  = request;
      @(negedge clk);
      in_desc  = reply;
      echoes.push_back(request);
      echoes.push_back(reply);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (10) @(negedge clk);
    check(requests.size() == 2 * EchoPairs, $sformatf(
          "%0d results for %0d echo frames", requests.size(), 2 * EchoPairs));
    if (requests.size() == 2 * EchoPairs) begin
      for (int k = 0; k < EchoPairs; k++) begin
        vfw_lookup_req_t request;
        vfw_lookup_req_t reply;
        bit [143:0]      source;
        bit [143:0]      target;
        bit [143:0]      lower;
        bit [143:0]      upper;
        request = requests[2*k];
        reply   = requests[2*k+1];
        source  = {echoes[2*k].src_addr, echoes[2*k].dst_port};
        target  = {echoes[2*k].dst_addr, echoes[2*k].dst_port};
        lower   = (source > target) ? target : source;
        upper   = (source > target) ? source : target;
        check(results[2*k+1] == results[2*k], $sformatf(
              "echo %0d: reply in buckets %h, request in %h", k, results[2*k+1], results[2*k]));
        check(request.key == reply.key, $sformatf("echo %0d: reply key %h, request key %h", k,
                                                  reply.key, request.key));
        check({request.key.lower_addr, request.key.lower_port} == lower
                && {request.key.upper_addr, request.key.upper_port} == upper
                && request.key.protocol == echoes[2*k].protocol
                && request.upper == (source > target) && reply.upper != request.upper,
              $sformatf("echo %0d: key %h, expected endpoints %h and %h", k, request.key, lower,
                        upper));
        for (int f = 0; f < 2; f++) begin
          check(requests[2*k+f].acl_key.src_port == echoes[2*k+f].src_port
                  && requests[2*k+f].acl_key.dst_port == echoes[2*k+f].dst_port,
                $sformatf("echo %0d frame %0d: ACL ports %h/%h, frame ports %h/%h", k, f,
                          requests[2*k+f].acl_key.src_port, requests[2*k+f].acl_key.dst_port,
                          echoes[2*k+f].src_port, echoes[2*k+f].dst_port));
        end
      end
    end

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
