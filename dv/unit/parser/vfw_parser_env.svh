// ============================================================================
// vfw_parser_env.svh : parser driver, monitor, scoreboard and coverage
// ============================================================================

localparam int MaxLatency = 16;

// ============================================================================
// Coverage
// ============================================================================

class vfw_parser_coverage;

  int status;
  int proto;
  int tags;
  int frag;
  int ext;

  // Own tally of the full cross, because not every simulator reports
  // covergroup figures
  int hits[string];
  int status_proto_hits[4][6];
  int status_hits[4];
  int proto_hits[6];
  int tag_hits[3];
  int frag_hits[3];
  int ext_hits[4];

  covergroup cross_cg;
    cp_status: coverpoint status {
      bins ok        = {0};
      bins non_ip    = {1};
      bins malformed = {2};
      bins too_deep  = {3};
    }
    cp_proto: coverpoint proto {
      bins tcp     = {0};
      bins udp     = {1};
      bins icmp    = {2};
      bins icmpv6  = {3};
      bins other   = {4};
      bins none    = {5};
    }
    cp_tags: coverpoint tags {
      bins untagged = {0};
      bins single   = {1};
      bins double   = {2};
    }
    cp_frag: coverpoint frag {
      bins none     = {0};
      bins first    = {1};
      bins nonfirst = {2};
    }
    cp_ext: coverpoint ext {
      bins zero  = {0};
      bins one   = {1};
      bins two   = {2};
      bins more  = {[3:15]};
    }
    x_all: cross cp_status, cp_proto, cp_tags, cp_frag, cp_ext;
  endgroup

  function new();
    cross_cg = new();
  endfunction

  function void sample(vfw_expect_t e);
    string key;
    status = int'(e.desc.status);
    proto  = (e.desc.status == PARSE_NON_IP) ? ClassNone : e.proto_class;
    tags   = e.tags;
    frag   = int'(e.desc.frag);
    ext    = (e.ext_count > 3) ? 3 : e.ext_count;
    cross_cg.sample();
    key = $sformatf("%0d%0d%0d%0d%0d", status, proto, tags, frag, ext);
    if (hits.exists(key)) hits[key]++;
    else hits[key] = 1;
    status_hits[status]++;
    status_proto_hits[status][proto]++;
    proto_hits[proto]++;
    tag_hits[tags]++;
    frag_hits[frag]++;
    ext_hits[ext]++;
  endfunction

  // Bins a frame can reach. IPv4 has no extension headers and never passes
  // the depth, a known protocol rules out a header fault before it, nothing
  // after a non-first fragment is checked, and an IPv6 fragment class needs a
  // fragment header.
  static function bit feasible(int status, int proto, int frag, int ext);
    case (status)
      1: return proto == ClassNone && frag == 0 && ext == 0;
      0: begin
        if (proto == ClassNone) return 1'b0;
        return frag == 0 || ext == 0 || ext >= 1;
      end
      2: begin
        if (proto == ClassOther || frag == 2) return 1'b0;
        if (proto == ClassNone && frag == 1) return ext >= 1;
        return 1'b1;
      end
      default: begin
        if (proto == ClassOther || frag == 2) return 1'b0;
        if (proto == ClassNone) return frag == 0 || ext >= 1;
        return (frag == 1) ? ext >= 2 : ext >= 1;
      end
    endcase
  endfunction

  function void report();
    string names_status[4] = '{"ok", "non_ip", "malformed", "too_deep"};
    string names_proto[6]  = '{"tcp", "udp", "icmp", "icmpv6", "other", "none"};
    string names_frag[3]   = '{"none", "first", "nonfirst"};
    string line;
    $display("coverage: status x protocol x tags x fragment x extension headers");
    line = "  status  ";
    foreach (status_hits[i]) line = {line, $sformatf(" %s=%0d", names_status[i], status_hits[i])};
    $display("%s", line);
    line = "  protocol";
    foreach (proto_hits[i]) line = {line, $sformatf(" %s=%0d", names_proto[i], proto_hits[i])};
    $display("%s", line);
    $display("  tags     0=%0d 1=%0d 2=%0d", tag_hits[0], tag_hits[1], tag_hits[2]);
    line = "  fragment";
    foreach (frag_hits[i]) line = {line, $sformatf(" %s=%0d", names_frag[i], frag_hits[i])};
    $display("%s", line);
    $display("  ext hdrs 0=%0d 1=%0d 2=%0d 3+=%0d", ext_hits[0], ext_hits[1], ext_hits[2], ext_hits[3]);
    $display("  status x protocol:      tcp    udp   icmp icmpv6  other   none");
    for (int i = 0; i < 4; i++) begin
      line = {"    ", names_status[i]};
      while (line.len() < 14) line = {line, " "};
      for (int k = 0; k < 6; k++) line = {line, $sformatf(" %6d", status_proto_hits[i][k])};
      $display("%s", line);
    end
    $display("  cross bins hit: %0d of 864 (status 4 x protocol 6 x tags 3 x fragment 3 x ext 4)",
             hits.num());
    begin
      int    reachable;
      int    reached;
      int    listed;
      string key;
      string missed;
      reachable = 0;
      reached   = 0;
      listed    = 0;
      missed    = "";
      for (int st = 0; st < 4; st++)
        for (int pr = 0; pr < 6; pr++)
          for (int tg = 0; tg < 3; tg++)
            for (int fr = 0; fr < 3; fr++)
              for (int ex = 0; ex < 4; ex++) begin
                if (!feasible(st, pr, fr, ex)) continue;
                reachable++;
                key = $sformatf("%0d%0d%0d%0d%0d", st, pr, tg, fr, ex);
                if (hits.exists(key)) begin
                  reached++;
                end else if (listed < 40) begin
                  missed = {missed, $sformatf(" %s/%s/%0d/%s/%0d", names_status[st], names_proto[pr],
                                             tg, names_frag[fr], ex)};
                  listed++;
                end
              end
      foreach (hits[k]) if (!feasible(k.substr(0, 0).atoi(), k.substr(1, 1).atoi(),
                                      k.substr(3, 3).atoi(), k.substr(4, 4).atoi()))
        $display("  bin outside the reachable set was hit: %s", k);
      $display("  reachable cross bins hit: %0d of %0d", reached, reachable);
      if (missed != "") $display("  missed (first %0d):%s", listed, missed);
    end
    $display("  covergroup get_coverage(): %0.1f%%", cross_cg.get_coverage());
  endfunction

endclass

// ============================================================================
// Scoreboard
// ============================================================================

class vfw_parser_scoreboard;

  vfw_expect_t expected[$];
  vfw_bytes_t  frames[$];
  string       labels[$];
  longint      sof_cycles[$];

  vfw_parser_coverage coverage;

  int     passed;
  int     failed;
  int     open_status_seen;
  int     open_fields;
  int     open_payload;
  int     open_wscale;
  int     open_frag;
  int     open_status_first;
  int     open_payload_first;
  int     open_wscale_first;
  int     open_frag_first;
  int     open_notes;
  int     beat_hits[4];
  int     full_last_beat;
  int     max_latency;
  int     latency_hits[MaxLatency + 2];
  longint last_desc_cycle;
  int     printed;
  int     print_limit;

  function new();
    coverage        = new();
    passed          = 0;
    failed          = 0;
    open_status_seen = 0;
    open_fields     = 0;
    open_payload    = 0;
    open_wscale     = 0;
    open_frag       = 0;
    open_status_first  = 0;
    open_payload_first = 0;
    open_wscale_first  = 0;
    open_frag_first    = 0;
    open_notes         = 0;
    full_last_beat     = 0;
    max_latency     = 0;
    last_desc_cycle = -10;
    printed         = 0;
    print_limit     = 30;
  endfunction

  function void add(vfw_expect_t e, vfw_bytes_t frame, string label);
    expected.push_back(e);
    frames.push_back(frame);
    labels.push_back(label);
  endfunction

  function int outstanding();
    return expected.size();
  endfunction

  // Frames cut or pending when reset is asserted are not checked.
  function void flush();
    expected.delete();
    frames.delete();
    labels.delete();
    sof_cycles.delete();
  endfunction

  function void fail(string message);
    failed++;
    if (printed < print_limit) $error("%s", message);
    else if (printed == print_limit) $error("further failures not printed");
    printed++;
  endfunction

  static function string hex(vfw_bytes_t frame, int limit = 160);
    string text;
    text = "";
    for (int i = 0; i < frame.size() && i < limit; i++) begin
      if (i % 32 == 0) text = {text, $sformatf("\n    %4d:", i)};
      text = {text, $sformatf(" %02x", frame[i])};
    end
    if (frame.size() > limit) text = {text, $sformatf("\n    ... %0d bytes in all", frame.size())};
    return text;
  endfunction

  // A result the rules leave open, where the design took the other reading
  function void note_open(string message, vfw_bytes_t frame);
    if (open_notes < 10) $display("note: open case, %s\n  frame:%s", message, hex(frame));
    open_notes++;
  endfunction

  function void sof_seen(longint cycle);
    sof_cycles.push_back(cycle);
  endfunction

  function void tick(longint cycle);
    if (sof_cycles.size() > 0 && cycle - sof_cycles[0] > MaxLatency) begin
      fail($sformatf("no descriptor within %0d cycles of sof at cycle %0d (%s, %0d bytes)%s",
                     MaxLatency, sof_cycles[0], labels.size() ? labels[0] : "?",
                     frames.size() ? frames[0].size() : 0,
                     frames.size() ? hex(frames[0]) : ""));
      void'(sof_cycles.pop_front());
      if (expected.size() > 0) begin
        void'(expected.pop_front());
        void'(frames.pop_front());
        void'(labels.pop_front());
      end
    end
  endfunction

  function string field_diff(string name, logic [127:0] seen, logic [127:0] want);
    if (seen !== want) return $sformatf("\n    %s expected %0h seen %0h", name, want, seen);
    return "";
  endfunction

  function void desc_seen(vfw_desc_t seen, longint cycle);
    vfw_expect_t e;
    vfw_bytes_t  frame;
    string       label;
    string       diff;
    int          latency;
    bit          status_ok;
    bit          full;

    if (cycle - last_desc_cycle < 2)
      fail($sformatf("descriptors at cycles %0d and %0d", last_desc_cycle, cycle));
    last_desc_cycle = cycle;

    if (expected.size() == 0 || sof_cycles.size() == 0) begin
      fail($sformatf("descriptor at cycle %0d with no frame outstanding: handle %0h status %0d",
                     cycle, seen.handle, seen.status));
      return;
    end
    e     = expected.pop_front();
    frame = frames.pop_front();
    label = labels.pop_front();
    latency = int'(cycle - sof_cycles.pop_front());
    if (latency > max_latency) max_latency = latency;
    latency_hits[latency > MaxLatency ? MaxLatency + 1 : latency]++;
    coverage.sample(e);
    beat_hits[frame.size() > 4 * BeatBytes ? 3 : (frame.size() + BeatBytes - 1) / BeatBytes - 2]++;
    if (frame.size() % BeatBytes == 0) full_last_beat++;

    diff = "";
    if (latency > MaxLatency) diff = {diff, $sformatf("\n    latency %0d cycles", latency)};
    diff = {diff, field_diff("handle", seen.handle, e.desc.handle)};
    status_ok = (seen.status === e.desc.status) || (e.alt_ok && seen.status === e.alt_status);
    if (!status_ok) begin
      diff = {diff, $sformatf("\n    status expected %s%s seen %s", e.desc.status.name(),
                              e.alt_ok ? {" or ", e.alt_status.name()} : "", seen.status.name())};
    end else if (e.alt_ok) begin
      open_status_seen++;
      if (seen.status === e.desc.status) open_status_first++;
      else note_open($sformatf("%s: design status %s, model first reading %s", label,
                               seen.status.name(), e.desc.status.name()), frame);
    end
    diff = {diff, field_diff("zone", seen.zone, e.desc.zone)};
    diff = {diff, field_diff("vlan_outer", seen.vlan_outer, e.desc.vlan_outer)};
    diff = {diff, field_diff("vlan_inner", seen.vlan_inner, e.desc.vlan_inner)};
    diff = {diff, field_diff("ipv6", seen.ipv6, e.desc.ipv6)};

    // Every field is defined for OK and non-IP
    full = (e.desc.status == PARSE_OK || e.desc.status == PARSE_NON_IP);
    if (full && status_ok) begin
      diff = {diff, field_diff("src_addr", seen.src_addr, e.desc.src_addr)};
      diff = {diff, field_diff("dst_addr", seen.dst_addr, e.desc.dst_addr)};
      diff = {diff, field_diff("protocol", seen.protocol, e.desc.protocol)};
      diff = {diff, field_diff("l4_valid", seen.l4_valid, e.desc.l4_valid)};
      diff = {diff, field_diff("src_port", seen.src_port, e.desc.src_port)};
      diff = {diff, field_diff("dst_port", seen.dst_port, e.desc.dst_port)};
      diff = {diff, field_diff("tcp_flags", seen.tcp_flags, e.desc.tcp_flags)};
      diff = {diff, field_diff("seq", seen.seq, e.desc.seq)};
      diff = {diff, field_diff("ack", seen.ack, e.desc.ack)};
      diff = {diff, field_diff("window", seen.window, e.desc.window)};
      if (!e.wscale_open) begin
        diff = {diff, field_diff("wscale_valid", seen.wscale_valid, e.desc.wscale_valid)};
        diff = {diff, field_diff("wscale", seen.wscale, e.desc.wscale)};
      end
      if (!e.payload_open) diff = {diff, field_diff("payload_len", seen.payload_len, e.desc.payload_len)};
      if (!e.frag_open) diff = {diff, field_diff("frag", seen.frag, e.desc.frag)};
      if (e.wscale_open || e.payload_open || e.frag_open) open_fields++;
      open_payload += e.payload_open;
      open_wscale  += e.wscale_open;
      open_frag    += e.frag_open;
      if (e.payload_open && seen.payload_len === e.desc.payload_len) open_payload_first++;
      if (e.wscale_open && seen.wscale_valid === e.desc.wscale_valid && seen.wscale === e.desc.wscale)
        open_wscale_first++;
      if (e.frag_open && seen.frag === e.desc.frag) open_frag_first++;
      if ((e.payload_open && seen.payload_len !== e.desc.payload_len) ||
          (e.wscale_open && (seen.wscale_valid !== e.desc.wscale_valid || seen.wscale !== e.desc.wscale)) ||
          (e.frag_open && seen.frag !== e.desc.frag))
        note_open($sformatf("%s: design payload_len %0d wscale %b/%0d frag %s, model first reading %0d %b/%0d %s",
                            label, seen.payload_len, seen.wscale_valid, seen.wscale, seen.frag.name(),
                            e.desc.payload_len, e.desc.wscale_valid, e.desc.wscale, e.desc.frag.name()),
                  frame);
    end

    if (diff == "") begin
      passed++;
    end else begin
      fail($sformatf("frame %s (%0d bytes), handle %0h, descriptor at cycle %0d:%s\n  frame:%s",
                     label, frame.size(), e.desc.handle, cycle, diff, hex(frame)));
    end
  endfunction

  function void report();
    string line;
    $display("descriptors: %0d matched, %0d failures, %0d outstanding", passed, failed, expected.size());
    $display("open results (either reading accepted): status %0d, frames with fields not compared %0d (payload_len %0d, wscale %0d, frag %0d)",
             open_status_seen, open_fields, open_payload, open_wscale, open_frag);
    $display("  design takes the model's first reading: status %0d of %0d, payload_len %0d of %0d, wscale %0d of %0d, frag %0d of %0d",
             open_status_first, open_status_seen, open_payload_first, open_payload,
             open_wscale_first, open_wscale, open_frag_first, open_frag);
    line = "latency (cycles from sof):";
    for (int i = 0; i <= MaxLatency + 1; i++)
      if (latency_hits[i] > 0) line = {line, $sformatf(" %0d:%0d", i, latency_hits[i])};
    $display("%s, max %0d", line, max_latency);
    $display("frames by beats: 2=%0d 3=%0d 4=%0d more=%0d, full last beat %0d",
             beat_hits[0], beat_hits[1], beat_hits[2], beat_hits[3], full_last_beat);
    coverage.report();
  endfunction

endclass

// ============================================================================
// Driver
// ============================================================================

class vfw_parser_driver;

  virtual vfw_parser_if vif;
  bit                   port;
  int unsigned          error_percent;

  function new(virtual vfw_parser_if vif, bit port);
    this.vif      = vif;
    this.port     = port;
    error_percent = 5;
  endfunction

  function vfw_beat_t idle_beat();
    vfw_beat_t beat;
    for (int i = 0; i < BeatBits / 32; i++) beat.data[32*i+:32] = $urandom;
    beat.keep  = $urandom;
    beat.last  = 1'($urandom);
    beat.error = 1'($urandom);
    return beat;
  endfunction

  // Inputs are held at random values while no beat is presented.
  task idle(int cycles);
    for (int i = 0; i < cycles; i++) begin
      @(posedge vif.clk);
      vif.rx_valid  <= 1'b0;
      vif.rx_sof    <= 1'b0;
      vif.rx_beat   <= idle_beat();
      vif.rx_handle <= vfw_handle_t'($urandom);
    end
  endtask

  // Beats go out on the next clock edges. With stop_beat >= 0 the frame
  // ends after that many beats, for a reset cut. With release_reset the
  // reset ends half a cycle after the first beat is driven, so the first
  // beat meets the first active clock edge.
  task send(vfw_bytes_t frame, vfw_handle_t handle, int stop_beat = -1, bit release_reset = 1'b0);
    int        beats;
    vfw_beat_t beat;
    int        index;
    beats = (frame.size() + BeatBytes - 1) / BeatBytes;
    for (int b = 0; b < beats; b++) begin
      if (stop_beat >= 0 && b >= stop_beat) break;
      beat = idle_beat();
      for (int k = 0; k < BeatBytes; k++) begin
        index = b * BeatBytes + k;
        beat.keep[k] = (index < frame.size());
        if (index < frame.size()) beat.data[8*k+:8] = frame[index];
      end
      beat.last  = (b == beats - 1);
      beat.error = beat.last && ($urandom_range(99, 0) < error_percent);
      @(posedge vif.clk);
      vif.rx_valid  <= 1'b1;
      vif.rx_sof    <= (b == 0);
      vif.rx_beat   <= beat;
      vif.rx_handle <= (b == 0) ? handle : vfw_handle_t'($urandom);
      if (b == 0 && release_reset) begin
        fork
          begin
            @(negedge vif.clk);
            vif.rst_n = 1'b1;
          end
        join_none
      end
    end
  endtask

endclass

// ============================================================================
// Monitor
// ============================================================================

class vfw_parser_monitor;

  virtual vfw_parser_if  vif;
  vfw_parser_scoreboard  scoreboard;
  longint                cycle;
  bit                    armed;
  int                    unknown_errors;

  function new(virtual vfw_parser_if vif, vfw_parser_scoreboard scoreboard);
    this.vif        = vif;
    this.scoreboard = scoreboard;
    cycle           = 0;
    armed           = 1'b0;
    unknown_errors  = 0;
  endfunction

  // Values are read at the clock edge, before the design updates them.
  task run();
    bit verbose;
    verbose = $test$plusargs("PARSER_VERBOSE");
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (!armed) continue;
      if (verbose)
        $display("%t cycle %0d: rst_n %b valid %b sof %b last %b keep %h handle %h desc_valid %b handle %h",
                 $time, cycle, vif.rst_n, vif.rx_valid, vif.rx_sof, vif.rx_beat.last,
                 vif.rx_beat.keep, vif.rx_handle, vif.desc_valid, vif.desc.handle);
      if (vif.rst_n !== 1'b1) begin
        if (vif.desc_valid !== 1'b0) scoreboard.fail($sformatf("desc_valid %b in reset at cycle %0d", vif.desc_valid, cycle));
        continue;
      end
      if (vif.rx_valid === 1'b1 && vif.rx_sof === 1'b1) scoreboard.sof_seen(cycle);
      if (vif.desc_valid === 1'b1) scoreboard.desc_seen(vif.desc, cycle);
      else if (vif.desc_valid !== 1'b0) scoreboard.fail($sformatf("desc_valid %b at cycle %0d", vif.desc_valid, cycle));
      scoreboard.tick(cycle);
    end
  endtask

endclass
