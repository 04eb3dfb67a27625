// ============================================================================
// vfw_tb_tcp.svh : top-level TCP tracking tests
// ============================================================================

class vfw_tcp_tests extends vfw_lookup_tests;
  // Endpoints of the connection under test: A sends on a_rx, B on the other
  // port, B listens on port 80 and A's port names the case
  bit        v6;
  bit [15:0] a_port = 16'd30000;
  int        a_rx;
  bit [15:0] window = 16'h8000;
  int        frame_length = 60;

  // Decisions compared with the reading of the specification
  int        expected;
  int        open_outcomes;

  function new(vfw_env env);
    super.new(env);
  endfunction

  task run(string name);
    env.test_name = name;
    case (name)
      "tcp_rst":             tcp_rst();
      "tcp_close":           tcp_close();
      "tcp_retransmit":      tcp_retransmit();
      "tcp_scale":           tcp_scale();
      "tcp_wrap":            tcp_wrap();
      "tcp_reopen":          tcp_reopen();
      "tcp_reopen_deny":     tcp_reopen_deny();
      "tcp_fcs":             tcp_fcs();
      "tcp_syn_ack_early":   tcp_syn_ack_early();
      "tcp_merged":          tcp_merged();
      "tcp_stateless":       tcp_stateless();
      "tcp_bidir_sweep":     tcp_bidir_sweep();
      default: begin
        super.run(name);
        return;
      end
    endcase
    $display("TCP: %0d decisions compared with the specification, %0d with an open outcome",
             expected, open_outcomes);
    env.finish();
  endtask

  // ==========================================================================
  // Segments and expectations
  // ==========================================================================

  function vfw_frame seg(bit from_a, byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                         int payload = 0, int wscale = -1, int win = -1, int port = -1);
    vfw_packet pkt = new();
    pkt.l3        = v6 ? L3_IPV6 : L3_IPV4;
    pkt.protocol  = ProtoTcp;
    pkt.src_addr  = from_a ? (v6 ? a6 : a4) : (v6 ? b6 : b4);
    pkt.dst_addr  = from_a ? (v6 ? b6 : b4) : (v6 ? a6 : a4);
    pkt.src_port  = from_a ? a_port : 16'd80;
    pkt.dst_port  = from_a ? 16'd80 : a_port;
    pkt.tcp_flags = flags;
    pkt.seq       = seq;
    pkt.ack       = ack;
    pkt.window    = win < 0 ? window : 16'(win);
    pkt.payload   = payload;
    pkt.frame_len = frame_length;
    pkt.smac      = {16'h0200, 16'(a_port), 16'(from_a)};
    if (wscale >= 0) pkt.set_wscale(wscale);
    if (port < 0) port = from_a ? a_rx : 1 - a_rx;
    return pkt.build(port);
  endfunction

  // A segment of 1,518 bytes on the wire, the rest of the frame as payload
  function vfw_frame long_seg(bit from_a, byte unsigned flags, bit [31:0] seq, bit [31:0] ack,
                              int wscale = -1, int port = -1);
    int headers = 14 + (v6 ? 40 : 20) + 20 + (wscale >= 0 ? 4 : 0);
    return seg(from_a, flags, seq, ack, 1514 - headers, wscale, -1, port);
  endfunction

  function int long_payload(int wscale = -1);
    return 1514 - (14 + (v6 ? 40 : 20) + 20 + (wscale >= 0 ? 4 : 0));
  endfunction

  function vfw_sb_item item_of(vfw_frame f);
    for (int i = env.sb.items[f.port].size() - 1; i >= 0; i--)
      if (env.sb.items[f.port][i].frame == f) return env.sb.items[f.port][i];
    return null;
  endfunction

  // The model's decision for a frame against the outcome the specification
  // gives. Directed cases leave no outcome open unless they say so.
  function void expect_seg(vfw_frame f, vfw_action_e action, vfw_reason_e reason, string what,
                           bit open_ok = 0);
    vfw_sb_item e = item_of(f);
    expected++;
    if (e == null) begin
      env.fail($sformatf("%s (port %0d): frame not received", what, a_port));
      return;
    end
    // An IPv6 insert may be refused at any occupancy (README section 3.2),
    // which the tests here, with a nearly empty table, do not expect to see
    foreach (e.alts[i]) if (e.alts[i].reason != DROP_TABLE_FULL) begin
      open_outcomes++;
      if (!open_ok)
        env.fail($sformatf("%s (port %0d): outcome %s %s left open", what, a_port,
                           e.alts[i].action.name(), e.alts[i].reason.name()));
      break;
    end
    if (e.decision.action != action || e.decision.reason != reason)
      env.fail($sformatf("%s (port %0d): the model decides %s %s, the specification %s %s", what,
                         a_port, e.decision.action.name(), e.decision.reason.name(),
                         action.name(), reason.name()));
  endfunction

  task send_ok(vfw_frame f, string what, int gap = 80);
    send_spaced(f, gap);
    expect_seg(f, ACT_FORWARD, DROP_NONE, what);
  endtask

  task send_invalid(vfw_frame f, string what, int gap = 80);
    send_spaced(f, gap);
    expect_seg(f, ACT_DROP, DROP_TCP_INVALID, what);
  endtask

  task send_drop(vfw_frame f, vfw_reason_e reason, string what, int gap = 80);
    send_spaced(f, gap);
    expect_seg(f, ACT_DROP, reason, what);
  endtask

  // Handshake without window scaling: SYN, SYN+ACK, ACK
  task open_conn(bit [31:0] a_isn, bit [31:0] b_isn);
    send_ok(seg(1, 8'h02, a_isn, 0), "SYN");
    send_ok(seg(0, 8'h12, b_isn, a_isn + 1), "SYN+ACK");
    send_ok(seg(1, 8'h10, a_isn + 1, b_isn + 1), "ACK of the SYN+ACK");
  endtask

  // The connection's state in the model
  // Updates whose last beat has passed are applied first
  function vfw_tb_conn_state_e state_of();
    vfw_frame     f = seg(1, 8'h10, 0, 0);
    vfw_tb_desc_t d = env.model.parse(f);
    bit           upper;
    string        key = env.model.key_of(d, upper);
    env.model.settle(env.cif.cycle);
    if (!env.model.conns.exists(key)) return PSEUDO_NEW;
    return env.model.conns[key].state;
  endfunction

  function bit conn_exists();
    vfw_frame     f = seg(1, 8'h10, 0, 0);
    vfw_tb_desc_t d = env.model.parse(f);
    bit           upper;
    env.model.settle(env.cif.cycle);
    return env.model.conns.exists(env.model.key_of(d, upper));
  endfunction

  function void expect_state(vfw_tb_conn_state_e state, string what);
    vfw_tb_conn_state_e seen = state_of();
    expected++;
    if (seen != state)
      env.fail($sformatf("%s (port %0d): the model holds %s, the specification %s", what, a_port,
                         seen.name(), state.name()));
  endfunction

  task tcp_start(bit mirror = 1);
    bit ok;
    stateful_setup(ok);
    if (!ok) env.fail("rule set not loaded");
    env.set_zone(0, ZONE_STATEFUL, ACT_DROP, mirror);
  endtask

  // ==========================================================================
  // RST in and out of window, SYN on an established connection
  // ==========================================================================

  task tcp_rst();
    bit [31:0] a, b;
    tcp_start();

    // Established, windows 0x8000 unscaled: a RST end may lie 0x8000 above
    // the edge and 65,535 below it
    a_port = 16'd30001;
    open_conn(1000, 5000);
    a = 1001;
    b = 5001;
    send_invalid(seg(1, 8'h04, a + 32'h8001, 0), "A RST one past the window");
    send_invalid(seg(1, 8'h14, a - 65536, b), "A RST one below the window");
    send_invalid(seg(0, 8'h04, b + 32'h8001, 0), "B RST one past the window");
    send_invalid(seg(0, 8'h14, b - 32'd65536, a), "B RST one below the window");
    send_ok(seg(1, 8'h18, a, b, 20), "data after out-of-window RSTs");
    a += 20;
    send_ok(seg(0, 8'h10, b, a), "ACK after out-of-window RSTs");
    expect_state(TCP_ESTABLISHED, "after out-of-window RSTs");
    send_ok(seg(1, 8'h04, a + 32'h8000 - 5, 32'hdead_beef, 5), "A RST at the window top, ACK clear");
    expect_state(TCP_CLOSED, "after the RST");
    send_invalid(seg(1, 8'h18, a, b, 10), "A data on a closed connection");
    send_invalid(seg(0, 8'h10, b, a), "B ACK on a closed connection");
    send_ok(seg(0, 8'h04, b - 65535, 0), "B RST at the window bottom on a closed connection");
    send_invalid(seg(0, 8'h04, b + 32'h8001, 0), "B RST past the window on a closed connection");
    send_invalid(seg(1, 8'h02, a - 1, 0), "A SYN at the edge less one on a closed connection");

    // Responder RST in syn_sent: only with ACK and the SYN acknowledged
    a_port = 16'd30002;
    send_ok(seg(1, 8'h02, 7000, 0), "SYN");
    send_invalid(seg(0, 8'h04, 9000, 0), "B RST without ACK in syn_sent");
    send_invalid(seg(0, 8'h14, 9000, 7002), "B RST acking past the SYN");
    send_invalid(seg(0, 8'h14, 9000, 7000), "B RST acking before the SYN");
    send_ok(seg(1, 8'h02, 7000, 0), "SYN again");
    send_invalid(seg(0, 8'h02, 9000, 0), "B plain SYN in syn_sent (simultaneous open)");
    send_ok(seg(0, 8'h14, 9000, 7001), "B RST acking the SYN");
    expect_state(TCP_CLOSED, "after the RST in syn_sent");
    send_invalid(seg(0, 8'h12, 9000, 7001), "SYN+ACK on the closed connection");

    // Originator RST in syn_sent: the responder's window is zero, so only
    // an end at or below the edge is in window
    a_port = 16'd30003;
    send_ok(seg(1, 8'h02, 7000, 0), "SYN");
    send_invalid(seg(1, 8'h04, 7002, 0), "A RST one past its edge in syn_sent");
    send_ok(seg(1, 8'h04, 7001, 0), "A RST at its edge in syn_sent");
    expect_state(TCP_CLOSED, "after the originator RST in syn_sent");

    // RST in syn_recv against the SYN's unscaled window
    a_port = 16'd30004;
    send_ok(seg(1, 8'h02, 100, 0, 0, -1, 1000), "SYN with window 1,000");
    send_ok(seg(0, 8'h12, 900, 101), "SYN+ACK");
    send_invalid(seg(0, 8'h04, 901 + 1001, 0), "B RST past the SYN window");
    send_ok(seg(0, 8'h04, 901 + 1000, 0), "B RST at the SYN window top");
    expect_state(TCP_CLOSED, "after the RST in syn_recv");
    send_invalid(seg(1, 8'h10, 101, 901), "ACK of the SYN+ACK after the RST");

    // SYN of either direction on an established connection
    a_port = 16'd30005;
    open_conn(32'h1234_0000, 32'h5678_0000);
    a = 32'h1234_0001;
    b = 32'h5678_0001;
    send_invalid(seg(1, 8'h02, a + 100, 0), "A SYN beyond the edge on established");
    send_invalid(seg(1, 8'h02, 32'h1234_0000, 0), "A SYN repeated on established");
    send_invalid(seg(0, 8'h02, b + 100, 0), "B SYN on established");
    send_invalid(seg(0, 8'h12, 32'h5678_0000, a), "B SYN+ACK repeated on established");
    send_invalid(seg(1, 8'h03, a, b), "A SYN+FIN");
    send_invalid(seg(1, 8'h00, a, b), "A segment with no flags");
    send_invalid(seg(0, 8'h08, b, a, 4), "B PSH alone");
    send_invalid(seg(1, 8'h01, a, b), "A FIN without ACK");
    send_ok(seg(1, 8'h18, a, b, 30), "A data after the SYNs");
    expect_state(TCP_ESTABLISHED, "after SYNs on established");

    // RST in fin_wait and in time_wait
    a_port = 16'd30006;
    open_conn(2000, 6000);
    send_ok(seg(1, 8'h11, 2001, 6001), "A FIN");
    send_ok(seg(0, 8'h04, 6001, 0), "B RST in fin_wait");
    expect_state(TCP_CLOSED, "after the RST in fin_wait");
    a_port = 16'd30007;
    open_conn(2000, 6000);
    send_ok(seg(1, 8'h11, 2001, 6001), "A FIN");
    send_ok(seg(0, 8'h11, 6001, 2002), "B FIN");
    send_ok(seg(1, 8'h10, 2002, 6002), "A ACK of B's FIN");
    expect_state(TCP_TIME_WAIT, "after both FINs");
    send_invalid(seg(1, 8'h04, 2002 + 32'h8001, 0), "A RST past the window in time_wait");
    send_ok(seg(1, 8'h04, 2002, 0), "A RST in time_wait");
    expect_state(TCP_CLOSED, "after the RST in time_wait");

    // IPv6: out of window, then in window
    v6 = 1;
    a_port = 16'd30008;
    open_conn(32'hffff_0000, 32'h0000_ff00);
    send_invalid(seg(0, 8'h04, 32'h0000_ff01 + 32'h8001, 0), "IPv6 B RST past the window");
    send_ok(seg(0, 8'h18, 32'h0000_ff01, 32'hffff_0001, 16), "IPv6 B data");
    send_ok(seg(0, 8'h04, 32'h0000_ff11, 0), "IPv6 B RST at the edge");
    send_invalid(seg(1, 8'h10, 32'hffff_0001, 32'h0000_ff11), "IPv6 A ACK after the RST");
    v6 = 0;
    finish_traffic();
  endtask

  // ==========================================================================
  // Close: both FIN orders, simultaneous close, data past a side's own FIN
  // ==========================================================================

  // One side closes first. first_a picks the side; the names below say
  // "first" and "second" for the two sides.
  task close_in_order(bit first_a, bit [15:0] port_number);
    bit [31:0] edge_of[2];
    bit [31:0] f, s;
    a_port = port_number;
    open_conn(3000, 8000);
    edge_of[1] = 3001;
    edge_of[0] = 8001;
    f = edge_of[first_a];
    s = edge_of[!first_a];
    send_ok(seg(first_a, 8'h18, f, s, 100), "first side data");
    f += 100;
    send_ok(seg(!first_a, 8'h10, s, f), "second side ACK");
    send_ok(seg(first_a, 8'h11, f, s), "first FIN");
    expect_state(TCP_FIN_WAIT, "after the first FIN");
    send_invalid(seg(first_a, 8'h18, f + 1, s, 10), "first side data past its FIN");
    send_invalid(seg(first_a, 8'h10, f + 2, s), "first side ACK one past its FIN");
    send_ok(seg(first_a, 8'h11, f, s), "first FIN repeated");
    send_ok(seg(first_a, 8'h10, f + 1, s), "first side ACK at its edge");
    send_ok(seg(!first_a, 8'h18, s, f + 1, 50), "second side data in fin_wait");
    s += 50;
    expect_state(TCP_FIN_WAIT, "after data in fin_wait");
    send_ok(seg(!first_a, 8'h11, s, f + 1), "second FIN");
    expect_state(TCP_CLOSING, "after the second FIN");
    send_invalid(seg(!first_a, 8'h18, s + 1, f + 1, 10), "second side data past its FIN");
    send_ok(seg(!first_a, 8'h10, s + 1, f + 1), "second side ACK in closing");
    expect_state(TCP_CLOSING, "after the second side's ACK");
    send_ok(seg(first_a, 8'h10, f + 1, s), "first side ACK short of the second FIN");
    expect_state(TCP_CLOSING, "after an ACK short of the second FIN");
    send_invalid(seg(1, 8'h02, edge_of[1] + 1000, 0), "A SYN beyond its edge in closing");
    send_ok(seg(first_a, 8'h10, f + 1, s + 1), "first side ACK of the second FIN");
    expect_state(TCP_TIME_WAIT, "after the ACK of the second FIN");
    send_ok(seg(!first_a, 8'h11, s, f + 1), "second FIN repeated in time_wait");
    send_ok(seg(first_a, 8'h10, f + 1, s + 1), "first side ACK in time_wait");
    send_invalid(seg(!first_a, 8'h18, s + 1, f + 1, 1), "second side data past its FIN in time_wait");
    send_invalid(seg(first_a, 8'h18, f + 1, s + 1, 1), "first side data past its FIN in time_wait");
    send_invalid(seg(!first_a, 8'h10, s + 1, f + 2), "ACK past the first side's edge");
    expect_state(TCP_TIME_WAIT, "at the end of the close");
    send_ok(seg(1, 8'h02, edge_of[1] + 1000, 0), "A SYN beyond its edge in time_wait");
  endtask

  task tcp_close();
    bit [31:0] a, b;
    tcp_start();
    close_in_order(1, 16'd31001);
    close_in_order(0, 16'd31002);

    // Simultaneous close: both FINs in the same cycle on both ports. Either
    // may be checked first, and each is valid either way.
    a_port = 16'd31003;
    open_conn(4000, 9000);
    a = 4001;
    b = 9001;
    begin
      vfw_frame fin_a = seg(1, 8'h11, a, b);
      vfw_frame fin_b = seg(0, 8'h11, b, a);
      env.send(fin_a.port, fin_a);
      env.send(fin_b.port, fin_b);
      env.cycles(100);
      expect_seg(fin_a, ACT_FORWARD, DROP_NONE, "A FIN of a simultaneous close", 1);
      expect_seg(fin_b, ACT_FORWARD, DROP_NONE, "B FIN of a simultaneous close", 1);
    end
    expect_state(TCP_CLOSING, "after crossing FINs");
    send_invalid(seg(1, 8'h18, a + 1, b + 1, 8), "A data past its FIN");
    send_invalid(seg(0, 8'h18, b + 1, a + 1, 8), "B data past its FIN");
    send_ok(seg(1, 8'h10, a + 1, b + 1), "A ACK of B's FIN");
    send_ok(seg(0, 8'h10, b + 1, a + 1), "B ACK of A's FIN");
    expect_state(TCP_TIME_WAIT, "after both ACKs");

    // FIN with data, repeated, and the other side's data acked past it
    a_port = 16'd31004;
    open_conn(32'h0001_0000, 32'h0002_0000);
    a = 32'h0001_0001;
    b = 32'h0002_0001;
    send_ok(seg(1, 8'h19, a, b, 20), "A FIN with 20 bytes");
    send_ok(seg(1, 8'h19, a, b, 20), "A FIN with data repeated");
    send_ok(seg(1, 8'h18, a + 5, b, 10), "A data inside its FIN");
    send_invalid(seg(1, 8'h19, a, b, 21), "A FIN with one more byte");
    send_ok(seg(0, 8'h10, b, a + 21), "B ACK of A's FIN");
    send_invalid(seg(0, 8'h10, b, a + 22), "B ACK past A's FIN");
    expect_state(TCP_FIN_WAIT, "after a FIN with data");

    // A 1,518-byte FIN is checked early but updates at its last beat: B's
    // acknowledgment of it is refused before that beat and taken after
    a_port = 16'd31005;
    open_conn(5000, 9000);
    begin
      int       p = long_payload();
      vfw_frame fin = long_seg(1, 8'h19, 5001, 9001);
      vfw_frame early = seg(0, 8'h10, 9001, 5001 + p + 1);
      vfw_frame short_ack = seg(0, 8'h10, 9001, 5001 + p);
      vfw_frame behind = seg(0, 8'h10, 9001, 5001);
      env.send(fin.port, fin);
      env.cycles(16);
      env.send(early.port, early);
      env.send(short_ack.port, short_ack);
      env.send(behind.port, behind);
      env.cycles(200);
      expected++;
      if (short_ack.first_cycle + 24 > fin.first_cycle + fin.beats() - 1)
        env.fail("the early acknowledgments did not start well before the FIN's last beat");
      expect_seg(fin, ACT_FORWARD, DROP_NONE, "long FIN");
      expect_seg(early, ACT_DROP, DROP_TCP_INVALID, "ACK of the long FIN before its last beat");
      expect_seg(short_ack, ACT_DROP, DROP_TCP_INVALID, "ACK of its data before its last beat");
      expect_seg(behind, ACT_FORWARD, DROP_NONE, "ACK of the old edge before its last beat", 1);
      send_ok(seg(0, 8'h10, 9001, 5001 + p + 1), "ACK of the long FIN after its last beat");
      send_invalid(seg(1, 8'h10, 5001 + p + 2, 9001), "A ACK past its long FIN");
      expect_state(TCP_FIN_WAIT, "after the long FIN");
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Retransmissions and the windows they leave
  // ==========================================================================

  task tcp_retransmit();
    bit [31:0] a, b;
    tcp_start();

    // SYN and SYN+ACK repeated
    a_port = 16'd32001;
    send_ok(seg(1, 8'h02, 1000, 0), "SYN");
    send_ok(seg(1, 8'h02, 1000, 0), "SYN repeated");
    send_invalid(seg(1, 8'h02, 1001, 0), "SYN with another sequence");
    send_invalid(seg(1, 8'h02, 1000, 0, 4), "SYN repeated with data");
    send_invalid(seg(1, 8'h10, 1001, 0), "A ACK in syn_sent");
    send_invalid(seg(0, 8'h12, 5000, 1002), "SYN+ACK acking past the SYN");
    send_ok(seg(0, 8'h12, 5000, 1001), "SYN+ACK");
    send_ok(seg(0, 8'h12, 5000, 1001), "SYN+ACK repeated");
    send_invalid(seg(0, 8'h12, 5001, 1001), "SYN+ACK with another sequence");
    send_invalid(seg(1, 8'h02, 1000, 0), "SYN repeated in syn_recv");
    send_invalid(seg(0, 8'h18, 5001, 1001, 10), "B data in syn_recv");
    send_invalid(seg(1, 8'h10, 1001, 5002), "A ACK past the SYN+ACK");
    send_invalid(seg(1, 8'h11, 1001, 5001), "A FIN as the third segment");
    send_ok(seg(1, 8'h10, 1001, 5001), "A ACK of the SYN+ACK");
    expect_state(TCP_ESTABLISHED, "after the handshake with repeats");
    a = 1001;
    b = 5001;

    // Data repeated, and a repeat older than the edge
    send_ok(seg(1, 8'h18, a, b, 100), "A data");
    send_ok(seg(1, 8'h18, a, b, 100), "A data repeated");
    send_ok(seg(1, 8'h18, a, b, 50), "A older data");
    a += 100;
    send_ok(seg(0, 8'h10, b, a, 0, -1, 2000), "B ACK with window 2,000");
    send_ok(seg(0, 8'h18, b, a, 200, -1, 2000), "B data with window 2,000");
    b += 200;
    send_ok(seg(0, 8'h18, b - 200, a, 100, -1, 60000), "B old repeat with window 60,000");
    send_invalid(seg(1, 8'h18, a + 1900, b, 101), "A data one past the 2,000 window");
    send_ok(seg(1, 8'h18, a + 1950, b, 50), "A data at the 2,000 window top");
    a += 2000;
    send_ok(seg(0, 8'h18, b - 200, a, 200, -1, 60000), "B repeat at its edge with window 60,000");
    send_ok(seg(1, 8'h18, a + 59990, b, 10), "A data at the 60,000 window top");
    a += 60000;
    send_ok(seg(1, 8'h18, a + 59990, b, 10), "A data at the 60,000 window top again");
    a += 60000;

    // Old segments against the 65,535 floor below the edge
    send_ok(seg(1, 8'h18, a - 65535 - 10, b, 10), "A data ending 65,535 below its edge");
    send_invalid(seg(1, 8'h18, a - 65536 - 10, b, 10), "A data ending 65,536 below its edge");
    send_ok(seg(0, 8'h10, b, a - 65535, 0, -1, 60000), "B ACK 65,535 below A's edge");
    send_invalid(seg(0, 8'h10, b, a - 65536, 0, -1, 60000), "B ACK 65,536 below A's edge");
    send_invalid(seg(0, 8'h10, b, a + 1, 0, -1, 60000), "B ACK one past A's edge");
    send_ok(seg(0, 8'h10, b, a, 0, -1, 60000), "B ACK of A's edge");

    // A zero window leaves room for empty segments only
    send_ok(seg(0, 8'h10, b, a, 0, -1, 0), "B ACK with window zero");
    send_invalid(seg(1, 8'h18, a, b, 1), "A probe of one byte into the zero window");
    send_ok(seg(1, 8'h10, a, b), "A empty segment at its edge");
    send_ok(seg(0, 8'h10, b, a, 0, -1, 10), "B ACK opening the window to 10");
    send_ok(seg(1, 8'h18, a, b, 10), "A data filling the window of 10");
    finish_traffic();
  endtask

  // ==========================================================================
  // Window scaling with the option on both SYNs, one or neither
  // ==========================================================================

  task scale_case(int a_scale, int b_scale, bit [15:0] port_number);
    bit          scaling = (a_scale >= 0) && (b_scale >= 0);
    int          a_shift = scaling ? (a_scale > 14 ? 14 : a_scale) : 0;
    int          b_shift = scaling ? (b_scale > 14 ? 14 : b_scale) : 0;
    int unsigned b_window;
    int unsigned a_window;
    int unsigned floor;
    bit [31:0]   a = 32'h7fff_ff00;
    bit [31:0]   b = 32'h0000_1000;
    a_port = port_number;

    // A's SYN window 1,000, B's SYN+ACK window 100. Both stay unscaled
    // until each side's next accepted segment.
    send_ok(seg(1, 8'h02, a - 1, 0, 0, a_scale, 1000), "SYN");
    send_ok(seg(0, 8'h12, b - 1, a, 0, b_scale, 100), "SYN+ACK");
    send_invalid(seg(1, 8'h18, a, b, 101, -1, 1000), "ACK with data one past the SYN+ACK window");
    send_ok(seg(1, 8'h18, a, b, 100, -1, 1000), "ACK with data at the SYN+ACK window top");
    a += 100;
    expect_state(TCP_ESTABLISHED, "after the handshake");
    send_invalid(seg(1, 8'h18, a, b, 101, -1, 1000), "A data past B's unscaled SYN+ACK window");

    // B's first segment after its SYN+ACK sets a window of 1,000, scaled
    b_window = 1000 << b_shift;
    a_window = 1000 << a_shift;
    send_ok(seg(0, 8'h10, b, a, 0, -1, 1000), "B ACK with window 1,000");
    send_invalid(seg(1, 8'h10, a + b_window + 1, b, 0, -1, 1000), "A ACK one past B's window");
    send_ok(seg(1, 8'h10, a + b_window, b, 0, -1, 1000), "A ACK at B's window top");
    a += b_window;
    send_invalid(seg(0, 8'h10, b + a_window + 1, a), "B ACK one past A's window");
    send_ok(seg(0, 8'h10, b + a_window, a, 0, -1, 1000), "B ACK at A's window top");
    b += a_window;

    // Below the edge: max(receiver's scaled window, 65,535) for segments,
    // max(sender's scaled window, 65,535) for acknowledgments
    floor = b_window > 65535 ? b_window : 65535;
    send_invalid(seg(1, 8'h10, a - floor - 1, b, 0, -1, 1000), "A ACK one below the floor");
    send_ok(seg(1, 8'h10, a - floor, b, 0, -1, 1000), "A ACK at the floor");
    floor = a_window > 65535 ? a_window : 65535;
    send_invalid(seg(1, 8'h10, a, b - floor - 1, 0, -1, 1000), "A acknowledgment one below the floor");
    send_ok(seg(1, 8'h10, a, b - floor, 0, -1, 1000), "A acknowledgment at the floor");
  endtask

  task tcp_scale();
    tcp_start();
    scale_case(7, 9, 16'd33001);
    scale_case(7, -1, 16'd33002);
    scale_case(-1, 9, 16'd33003);
    scale_case(-1, -1, 16'd33004);
    scale_case(3, 20, 16'd33005);
    finish_traffic();
  endtask

  // ==========================================================================
  // Sequence numbers across 2^32
  // ==========================================================================

  task tcp_wrap();
    bit [31:0] a, b;
    tcp_start();

    // Both initial sequence numbers just below the wrap
    a_port = 16'd34001;
    open_conn(32'hffff_fff0, 32'hffff_ff80);
    a = 32'hffff_fff1;
    b = 32'hffff_ff81;
    send_ok(seg(1, 8'h18, a, b, 100), "A data across the wrap");
    a += 100;
    send_ok(seg(0, 8'h18, b, a, 200), "B data across the wrap");
    b += 200;
    send_ok(seg(1, 8'h18, 32'hffff_fff1, b, 10), "A old repeat from before the wrap");
    send_invalid(seg(1, 8'h18, a + 32'h8000 - 9, b, 10), "A data one past the window");
    send_ok(seg(1, 8'h18, a + 32'h8000 - 10, b, 10), "A data at the window top");
    a += 32'h8000;
    send_invalid(seg(0, 8'h10, b, a + 1), "B ACK one past A's edge");
    send_ok(seg(0, 8'h10, b, a - 65535), "B ACK 65,535 below A's edge");
    send_invalid(seg(0, 8'h04, b - 65536, 0), "B RST below the window across the wrap");

    // Close to time_wait, then SYNs around the half-space boundary
    send_ok(seg(1, 8'h11, a, b), "A FIN");
    send_ok(seg(0, 8'h11, b, a + 1), "B FIN");
    send_ok(seg(1, 8'h10, a + 1, b + 1), "A ACK of B's FIN");
    expect_state(TCP_TIME_WAIT, "after the close");
    a += 1;
    send_invalid(seg(1, 8'h02, a, 0), "SYN at the edge");
    send_invalid(seg(1, 8'h02, a - 1, 0), "SYN one behind the edge");
    send_invalid(seg(1, 8'h02, a + 32'h8000_0000, 0), "SYN 2^31 past the edge");
    send_ok(seg(1, 8'h02, a + 32'h7fff_ffff, 0), "SYN 2^31 - 1 past the edge");
    a = a + 32'h8000_0000;
    send_ok(seg(0, 8'h12, 32'hffff_fffe, a), "SYN+ACK of the reopened connection");
    send_ok(seg(1, 8'h10, a, 32'hffff_ffff), "ACK of the SYN+ACK");
    send_ok(seg(0, 8'h18, 32'hffff_ffff, a, 40), "B data across the wrap");
    send_ok(seg(1, 8'h10, a, 32'd39), "A ACK across the wrap");
    expect_state(TCP_ESTABLISHED, "after the reopen across the wrap");

    // A SYN whose end is exactly zero
    a_port = 16'd34002;
    open_conn(32'hffff_ffff, 32'h7fff_ffff);
    send_ok(seg(1, 8'h18, 32'h0, 32'h8000_0000, 64), "A data from sequence 0");
    send_ok(seg(0, 8'h18, 32'h8000_0000, 32'd64, 64), "B data from 2^31");
    send_invalid(seg(0, 8'h10, 32'h8000_0040, 32'd65), "B ACK one past A's edge");
    finish_traffic();
  endtask

  // ==========================================================================
  // Reopen after close
  // ==========================================================================

  // Establish, exchange data and close by FINs. The originator's edge is
  // returned.
  task close_conn(bit [31:0] a_isn, bit [31:0] b_isn, output bit [31:0] a_edge,
                  output bit [31:0] b_edge);
    open_conn(a_isn, b_isn);
    send_ok(seg(1, 8'h18, a_isn + 1, b_isn + 1, 30), "A data");
    send_ok(seg(1, 8'h11, a_isn + 31, b_isn + 1), "A FIN");
    send_ok(seg(0, 8'h11, b_isn + 1, a_isn + 32), "B FIN");
    send_ok(seg(1, 8'h10, a_isn + 32, b_isn + 2), "A ACK of B's FIN");
    expect_state(TCP_TIME_WAIT, "after the close");
    a_edge = a_isn + 32;
    b_edge = b_isn + 2;
  endtask

  task tcp_reopen();
    bit [31:0] a, b;
    tcp_start();

    // From time_wait: SYNs that do not reopen, then one that does
    a_port = 16'd35001;
    close_conn(1000, 5000, a, b);
    send_invalid(seg(0, 8'h02, b + 100, 0), "B plain SYN in time_wait");
    send_invalid(seg(1, 8'h12, a + 100, b), "A SYN+ACK in time_wait");
    send_invalid(seg(1, 8'h02, a, 0), "A SYN at the edge in time_wait");
    send_ok(seg(1, 8'h02, a + 5000, 0, 0, 6), "A SYN beyond the edge");
    expect_state(TCP_SYN_SENT, "after the reopening SYN");
    send_invalid(seg(0, 8'h11, b - 1, a), "B FIN of the old connection after the reopen");
    send_invalid(seg(0, 8'h12, 90000, a + 5000), "SYN+ACK acking the old edge");
    send_ok(seg(0, 8'h12, 90000, a + 5001, 0, 6), "SYN+ACK of the new connection");
    send_ok(seg(1, 8'h10, a + 5001, 90001), "ACK of the new connection");
    send_ok(seg(1, 8'h18, a + 5001, 90001, 100), "A data on the new connection");
    send_ok(seg(0, 8'h18, 90001, a + 5101, 100), "B data on the new connection");
    expect_state(TCP_ESTABLISHED, "after the new handshake");

    // From closed after a RST
    a_port = 16'd35002;
    open_conn(2000, 6000);
    send_ok(seg(0, 8'h04, 6001, 0), "B RST");
    send_invalid(seg(1, 8'h02, 2001, 0), "A SYN at the edge on closed");
    send_invalid(seg(0, 8'h02, 7000, 0), "B SYN on closed");
    send_ok(seg(1, 8'h02, 2001 + 32'h7fff_ffff, 0), "A SYN 2^31 - 1 beyond the edge on closed");
    expect_state(TCP_SYN_SENT, "after the reopen from closed");
    send_ok(seg(0, 8'h12, 6500, 2001 + 32'h8000_0000), "SYN+ACK after the reopen");
    send_ok(seg(1, 8'h10, 2001 + 32'h8000_0000, 6501), "ACK after the reopen");

    // A reopened connection reopens again after its own close
    a_port = 16'd35003;
    close_conn(3000, 7000, a, b);
    send_ok(seg(1, 8'h02, a + 1, 0), "A SYN one beyond the edge");
    send_ok(seg(1, 8'h04, a + 2, 0), "A RST at the new edge");
    expect_state(TCP_CLOSED, "after the RST of the reopened connection");
    send_invalid(seg(1, 8'h02, a + 2, 0), "A SYN at the new edge");
    send_ok(seg(1, 8'h02, a + 3, 0), "A SYN one beyond the new edge");
    send_ok(seg(0, 8'h12, 1, a + 4), "SYN+ACK of the third connection");
    send_ok(seg(1, 8'h10, a + 4, 2), "ACK of the third connection");

    // Not from fin_wait or closing
    a_port = 16'd35004;
    open_conn(4000, 8000);
    send_ok(seg(1, 8'h11, 4001, 8001), "A FIN");
    send_invalid(seg(1, 8'h02, 4100, 0), "A SYN beyond the edge in fin_wait");
    send_ok(seg(0, 8'h11, 8001, 4002), "B FIN");
    send_invalid(seg(1, 8'h02, 4100, 0), "A SYN beyond the edge in closing");
    finish_traffic();
  endtask

  // The ACL decides a reopening SYN: a commit in keep mode denies port 80,
  // the reopening SYN is denied, and after a second commit that allows it
  // through rule slot 5 the reopened connection carries that rule.
  task tcp_reopen_deny();
    vfw_rule   rules[$];
    vfw_rule   deny = new();
    bit        ok;
    bit [31:0] a, b;
    tcp_start();
    env.set_ctrl(0, 0);

    a_port = 16'd36001;
    close_conn(1000, 5000, a, b);
    deny.action      = ACT_DROP;
    deny.proto_value = ProtoTcp;
    deny.proto_mask  = 8'hff;
    deny.dport_lo    = 16'd80;
    deny.dport_hi    = 16'd80;
    rules.push_back(deny);
    rules.push_back(allow_all());
    load_rules(rules, ok);
    if (!ok) return;
    env.cycles(200);
    send_ok(seg(1, 8'h10, a, b), "A ACK in time_wait under the new set");
    send_drop(seg(1, 8'h02, a + 1000, 0), DROP_ACL_DENY, "reopening SYN that the set denies");
    send_drop(seg(1, 8'h02, a + 2000, 0), DROP_ACL_DENY, "second reopening SYN denied");

    // Allowed again through a rule with mirror, so the host copy shows
    // the reopened connection's rule and generation
    rules.delete();
    begin
      vfw_rule allow = allow_all();
      allow.proto_value = ProtoTcp;
      allow.proto_mask  = 8'hff;
      allow.mirror      = 1;
      rules.push_back(allow);
    end
    load_rules(rules, ok);
    if (!ok) return;
    env.cycles(200);
    send_ok(seg(1, 8'h02, a + 3000, 0), "reopening SYN allowed by the new rule");
    send_ok(seg(0, 8'h12, 70000, a + 3001), "SYN+ACK of the reopened connection");
    send_ok(seg(1, 8'h10, a + 3001, 70001), "ACK of the reopened connection");
    expect_state(TCP_ESTABLISHED, "after the allowed reopen");
    begin
      vfw_frame   f = seg(1, 8'h18, a + 3001, 70001, 12);
      vfw_sb_item e;
      send_ok(f, "data on the reopened connection");
      e = item_of(f);
      expected++;
      if (e != null && !(e.decision.rule_valid && e.decision.source == SRC_CONN &&
                         e.decision.generation == env.model.generation && !e.retag_open))
        env.fail($sformatf("reopened connection: the model keeps rule %0d valid %0d gen %0d",
                           e.decision.rule, e.decision.rule_valid, e.decision.generation));
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // Segments ending with an FCS error
  // ==========================================================================

  task tcp_fcs();
    vfw_frame f;
    int       creates;
    int       p;
    tcp_start(0);

    // A short SYN in error leaves nothing; the next SYN opens
    a_port = 16'd37001;
    f = seg(1, 8'h02, 1000, 0);
    f.error = 1;
    send_ok(f, "short SYN in error", 200);
    send_drop(seg(0, 8'h12, 5000, 1001), DROP_TCP_NO_CONN, "SYN+ACK after the errored SYN");
    open_conn(1000, 5000);

    // A long first SYN in error: its SYN+ACK decided before the last beat
    // passes, later frames find no connection, and no create event is sent
    for (int offset = 0; offset < 3; offset++) begin
      vfw_frame syn;
      a_port = 16'(37010 + offset);
      creates = env.sb.creates;
      syn = long_seg(1, 8'h02, 2000, 0);
      syn.error = 1;
      env.send(syn.port, syn);
      env.cycles(8 + 4 * offset);
      begin
        vfw_frame reply = seg(0, 8'h12, 6000, 2001 + long_payload());
        send_spaced(reply, 300);
        expect_seg(reply, ACT_FORWARD, DROP_NONE, "SYN+ACK before the errored SYN's end");
      end
      expect_seg(syn, ACT_FORWARD, DROP_NONE, "long SYN in error, decided before its end");
      send_drop(seg(1, 8'h10, 2001 + long_payload(), 6001), DROP_TCP_NO_CONN,
                "ACK after the errored long SYN");
      send_drop(seg(0, 8'h12, 6000, 2001 + long_payload()), DROP_TCP_NO_CONN,
                "SYN+ACK repeated after the errored long SYN");
      if (env.sb.creates != creates)
        env.fail($sformatf("create event for the errored SYN of port %0d", a_port));
      send_ok(seg(1, 8'h02, 2000, 0), "short SYN after the errored long SYN");
    end

    // A SYN+ACK just after the errored SYN's last beat finds it deleted or
    // being deleted
    for (int gap = 0; gap <= 12; gap += 4) begin
      vfw_frame syn;
      vfw_frame reply;
      a_port = 16'(37020 + gap);
      syn = long_seg(1, 8'h02, 2000, 0);
      syn.error = 1;
      env.send(syn.port, syn);
      env.cycles(syn.beats() + gap);
      reply = seg(0, 8'h12, 6000, 2001 + long_payload());
      send_spaced(reply, 200);
      expect_seg(reply, ACT_DROP, DROP_TCP_NO_CONN, $sformatf("SYN+ACK %0d cycles after the end",
                                                              gap), 1);
    end

    // Two originator SYNs in flight, one on each port: the connection stays
    // while either commits without error
    for (int which = 0; which < 3; which++) begin
      vfw_frame first;
      vfw_frame second;
      a_port = 16'(37030 + which);
      creates = env.sb.creates;
      first  = long_seg(1, 8'h02, 3000, 0);
      second = seg(1, 8'h02, 3000, 0, long_payload(), -1, -1, 1 - a_rx);
      first.error  = (which != 1);
      second.error = (which != 0);
      env.send(first.port, first);
      env.cycles(6);
      env.send(second.port, second);
      env.cycles(300);
      expect_seg(first, ACT_FORWARD, DROP_NONE, "first SYN of two");
      expect_seg(second, ACT_FORWARD, DROP_NONE, "second SYN of two");
      if (which < 2) begin
        send_ok(seg(0, 8'h12, 7000, 3001 + long_payload()), "SYN+ACK after one good SYN");
        if (env.sb.creates != creates + 1)
          env.fail($sformatf("%0d create events for one connection on port %0d",
                             env.sb.creates - creates, a_port));
      end else begin
        send_drop(seg(0, 8'h12, 7000, 3001 + long_payload()), DROP_TCP_NO_CONN,
                  "SYN+ACK after two errored SYNs");
        if (env.sb.creates != creates)
          env.fail($sformatf("create event after two errored SYNs on port %0d", a_port));
      end
    end

    // Later frames in error change nothing: long data, a short FIN, a RST,
    // and a SYN+ACK
    a_port = 16'd37040;
    open_conn(32'hffff_f000, 9000);
    p = long_payload();
    f = long_seg(1, 8'h18, 32'hffff_f001, 9001);
    f.error = 1;
    send_spaced(f, 200);
    expect_seg(f, ACT_FORWARD, DROP_NONE, "long data in error");
    send_invalid(seg(0, 8'h10, 9001, 32'hffff_f001 + p), "B ACK of the errored data");
    send_ok(seg(1, 8'h18, 32'hffff_f001, 9001, 20), "A data at the old edge");
    f = seg(1, 8'h11, 32'hffff_f015, 9001);
    f.error = 1;
    send_ok(f, "short FIN in error");
    send_ok(seg(1, 8'h18, 32'hffff_f015, 9001, 10), "A data where the FIN was");
    expect_state(TCP_ESTABLISHED, "after the errored FIN");
    f = seg(0, 8'h04, 9001, 0);
    f.error = 1;
    send_ok(f, "short RST in error");
    send_ok(seg(0, 8'h10, 9001, 32'hffff_f01f), "B ACK after the errored RST");
    expect_state(TCP_ESTABLISHED, "after the errored RST");

    a_port = 16'd37041;
    send_ok(seg(1, 8'h02, 500, 0), "SYN");
    f = seg(0, 8'h12, 800, 501);
    f.error = 1;
    send_ok(f, "short SYN+ACK in error");
    send_invalid(seg(1, 8'h10, 501, 801), "ACK after the errored SYN+ACK");
    send_ok(seg(0, 8'h12, 800, 501), "SYN+ACK again");
    send_ok(seg(1, 8'h10, 501, 801), "ACK");

    // A long first SYN without error commits; a later errored originator
    // frame does not delete the connection
    a_port = 16'd37042;
    creates = env.sb.creates;
    send_ok(long_seg(1, 8'h02, 600, 0), "long SYN", 200);
    send_ok(seg(0, 8'h12, 900, 601 + long_payload()), "SYN+ACK");
    f = seg(1, 8'h10, 601 + long_payload(), 901);
    f.error = 1;
    send_ok(f, "ACK in error");
    send_ok(seg(1, 8'h10, 601 + long_payload(), 901), "ACK");
    env.cycles(200);
    if (env.sb.creates != creates + 1)
      env.fail($sformatf("%0d create events for the long SYN's connection", env.sb.creates - creates));

    // A reopening SYN in error leaves the connection in time_wait as it was
    a_port = 16'd37043;
    begin
      bit [31:0] a, b;
      close_conn(4000, 8000, a, b);
      f = seg(1, 8'h02, a + 100, 0);
      f.error = 1;
      send_ok(f, "reopening SYN in error", 200);
      expect_state(TCP_TIME_WAIT, "after the errored reopen");
      send_ok(seg(0, 8'h11, b - 1, a), "B FIN repeated after the errored reopen");
      send_ok(seg(1, 8'h02, a + 100, 0), "SYN after the errored reopen");
    end
    finish_traffic();
  endtask

  // ==========================================================================
  // SYN+ACK ahead of its SYN's commit
  // ==========================================================================

  task tcp_syn_ack_early();
    vfw_frame syn;
    int       p;
    tcp_start();

    // A short SYN+ACK on the other port while the SYN is still looked up.
    // It waits and is looked up afresh once the SYN's lookup ends.
    for (int gap = 3; gap <= 9; gap += 2) begin
      vfw_frame reply;
      a_port = 16'(38000 + gap);
      syn = seg(1, 8'h02, 100, 0);
      env.send(syn.port, syn);
      env.cycles(gap);
      reply = seg(0, 8'h12, 500, 101);
      env.send(reply.port, reply);
      env.cycles(200);
      expect_seg(syn, ACT_FORWARD, DROP_NONE, "SYN");
      expect_seg(reply, ACT_FORWARD, DROP_NONE, $sformatf("SYN+ACK %0d cycles behind", gap));
      send_ok(seg(1, 8'h10, 101, 501), "ACK");
    end

    // Long SYNs, each followed on the other port before its last beat by
    // SYN+ACKs and other responder segments
    for (int family = 0; family < 2; family++) begin
      v6 = family;
      p  = long_payload(7);

      // A wrong acknowledgment first, then the right one and its repeat,
      // then responder data, which syn_recv refuses
      a_port = 16'(38100 + family);
      syn = long_seg(1, 8'h02, 100, 0, 7);
      env.send(syn.port, syn);
      env.cycles(6);
      begin
        vfw_frame wrong = seg(0, 8'h12, 500, 101, 0, 7);
        vfw_frame right = seg(0, 8'h12, 500, 101 + p, 0, 7, 1000);
        vfw_frame again = seg(0, 8'h12, 500, 101 + p, 0, 7, 1000);
        vfw_frame data  = seg(0, 8'h18, 501, 101 + p, 8);
        env.send(wrong.port, wrong);
        env.send(right.port, right);
        env.send(again.port, again);
        env.send(data.port, data);
        env.cycles(300);
        expected++;
        if (data.first_cycle >= syn.first_cycle + syn.beats() - 1)
          env.fail("responder segments did not start before the SYN's last beat");
        expect_seg(syn, ACT_FORWARD, DROP_NONE, "long SYN");
        expect_seg(wrong, ACT_DROP, DROP_TCP_INVALID, "early SYN+ACK acking short of the data");
        expect_seg(right, ACT_FORWARD, DROP_NONE, "early SYN+ACK");
        expect_seg(again, ACT_FORWARD, DROP_NONE, "early SYN+ACK repeated");
        expect_seg(data, ACT_DROP, DROP_TCP_INVALID, "early responder data in syn_recv");
      end

      // Scaling on: B's SYN+ACK window of 1,000 stays unscaled until B's
      // next segment, which scales it by 2^7
      send_invalid(seg(1, 8'h18, 101 + p, 501, 1001), "ACK with data past the unscaled window");
      send_ok(seg(1, 8'h18, 101 + p, 501, 1000), "ACK with data at the unscaled window top");
      send_ok(seg(0, 8'h10, 501, 101 + p + 1000, 0, -1, 1000), "B ACK with window 1,000");
      send_ok(seg(1, 8'h10, 101 + p + 1000 + 128000, 501), "A ACK at B's scaled window top");

      // An early RST of the responder closes the connection in syn_recv
      a_port = 16'(38110 + family);
      syn = long_seg(1, 8'h02, 100, 0);
      env.send(syn.port, syn);
      env.cycles(6);
      begin
        vfw_frame reply = seg(0, 8'h12, 500, 101 + long_payload());
        vfw_frame reset = seg(0, 8'h04, 501, 0);
        env.send(reply.port, reply);
        env.send(reset.port, reset);
        env.cycles(300);
        expect_seg(reply, ACT_FORWARD, DROP_NONE, "early SYN+ACK before a RST");
        expect_seg(reset, ACT_FORWARD, DROP_NONE, "early RST in syn_recv");
      end
      send_invalid(seg(1, 8'h10, 101 + long_payload(), 501), "ACK after the RST");
    end
    v6 = 0;
    finish_traffic();
  endtask

  // ==========================================================================
  // Frames waiting behind their key's first lookup (section 7.5)
  // ==========================================================================

  // Frames sent back to back at line rate on one port, each expected to
  // meet the state the ones ahead of it left
  task burst(vfw_frame frames[$], vfw_action_e actions[$], vfw_reason_e reasons[$],
             string names[$]);
    foreach (frames[i]) env.send(frames[i].port, frames[i]);
    env.cycles(300);
    foreach (frames[i]) expect_seg(frames[i], actions[i], reasons[i], names[i]);
  endtask

  task tcp_merged();
    vfw_frame    frames[$];
    vfw_action_e actions[$];
    vfw_reason_e reasons[$];
    string       names[$];
    tcp_start();

    for (int family = 0; family < 2; family++) begin
      v6 = family;

      // Behind an allowed SYN: a repeat, segments syn_sent refuses, a RST
      // that closes, a SYN the closed state refuses and one that reopens
      a_port = 16'(39000 + family);
      frames = '{seg(1, 8'h02, 100, 0), seg(1, 8'h02, 100, 0), seg(1, 8'h10, 101, 0),
                 seg(1, 8'h02, 99, 0), seg(1, 8'h04, 101, 0), seg(1, 8'h02, 100, 0),
                 seg(1, 8'h10, 101, 0), seg(1, 8'h02, 200, 0)};
      actions = '{ACT_FORWARD, ACT_FORWARD, ACT_DROP, ACT_DROP, ACT_FORWARD, ACT_DROP, ACT_DROP,
                  ACT_FORWARD};
      reasons = '{DROP_NONE, DROP_NONE, DROP_TCP_INVALID, DROP_TCP_INVALID, DROP_NONE,
                  DROP_TCP_INVALID, DROP_TCP_INVALID, DROP_NONE};
      names = '{"SYN", "SYN repeated", "ACK in syn_sent", "SYN with another sequence",
                "RST at the edge", "SYN on closed", "ACK on closed", "reopening SYN"};
      burst(frames, actions, reasons, names);
      expect_state(TCP_SYN_SENT, "after the burst behind a SYN");
      send_ok(seg(0, 8'h12, 700, 201), "SYN+ACK of the reopened connection");

      // Behind a stray ACK: every frame is looked up afresh, so the SYN
      // opens and the frames behind it meet syn_sent
      a_port = 16'(39010 + family);
      frames = '{seg(1, 8'h10, 100, 0), seg(1, 8'h11, 100, 0), seg(1, 8'h02, 300, 0),
                 seg(1, 8'h02, 300, 0), seg(1, 8'h10, 301, 0), seg(1, 8'h04, 302, 0),
                 seg(1, 8'h04, 301, 0)};
      actions = '{ACT_DROP, ACT_DROP, ACT_FORWARD, ACT_FORWARD, ACT_DROP, ACT_DROP, ACT_FORWARD};
      reasons = '{DROP_TCP_NO_CONN, DROP_TCP_NO_CONN, DROP_NONE, DROP_NONE, DROP_TCP_INVALID,
                  DROP_TCP_INVALID, DROP_NONE};
      names = '{"stray ACK", "stray FIN behind it", "SYN behind the strays", "SYN repeated",
                "ACK in syn_sent", "RST past the edge", "RST at the edge"};
      burst(frames, actions, reasons, names);
      expect_state(TCP_CLOSED, "after the burst behind a stray ACK");

      // Both directions at once: the responder's frames on the other port
      // start while the SYN is looked up and are looked up afresh after it
      a_port = 16'(39020 + family);
      begin
        vfw_frame syn = seg(1, 8'h02, 400, 0);
        vfw_frame originator[$];
        vfw_frame responder[$];
        env.send(syn.port, syn);
        env.cycles(4);
        responder = '{seg(0, 8'h12, 800, 401), seg(0, 8'h18, 801, 401, 10),
                      seg(0, 8'h12, 800, 401), seg(0, 8'h12, 801, 401)};
        foreach (responder[i]) env.send(responder[i].port, responder[i]);
        env.cycles(60);
        originator = '{seg(1, 8'h10, 401, 801), seg(1, 8'h18, 401, 801, 10)};
        foreach (originator[i]) env.send(originator[i].port, originator[i]);
        env.cycles(300);
        expect_seg(syn, ACT_FORWARD, DROP_NONE, "SYN");
        expect_seg(responder[0], ACT_FORWARD, DROP_NONE, "SYN+ACK during the lookup");
        expect_seg(responder[1], ACT_DROP, DROP_TCP_INVALID, "responder data in syn_recv");
        expect_seg(responder[2], ACT_FORWARD, DROP_NONE, "SYN+ACK repeated");
        expect_seg(responder[3], ACT_DROP, DROP_TCP_INVALID, "SYN+ACK with another sequence");
        expect_seg(originator[0], ACT_FORWARD, DROP_NONE, "ACK of the SYN+ACK");
        expect_seg(originator[1], ACT_FORWARD, DROP_NONE, "data after the ACK");
        expect_state(TCP_ESTABLISHED, "after both directions' bursts");
      end

      // A reopening SYN with the old connection's FIN and the new SYN+ACK
      // arriving on the other port during its lookup
      a_port = 16'(39030 + family);
      begin
        bit [31:0] a, b;
        vfw_frame  syn;
        vfw_frame  originator[$];
        vfw_frame  responder[$];
        close_conn(600, 900, a, b);
        syn = seg(1, 8'h02, a + 50, 0);
        env.send(syn.port, syn);
        originator = '{seg(1, 8'h02, a + 50, 0), seg(1, 8'h10, a + 51, 0)};
        foreach (originator[i]) env.send(originator[i].port, originator[i]);
        env.cycles(5);
        responder = '{seg(0, 8'h11, b - 1, a), seg(0, 8'h12, 3000, a + 51)};
        foreach (responder[i]) env.send(responder[i].port, responder[i]);
        env.cycles(60);
        originator.push_back(seg(1, 8'h10, a + 51, 3001));
        env.send(originator[2].port, originator[2]);
        env.cycles(200);
        expect_seg(syn, ACT_FORWARD, DROP_NONE, "reopening SYN");
        // The SYN+ACK's update comes within the model's check window of
        // the repeat, which therefore may also be refused
        expect_seg(originator[0], ACT_FORWARD, DROP_NONE, "reopening SYN repeated", 1);
        expect_seg(originator[1], ACT_DROP, DROP_TCP_INVALID, "ACK behind the reopening SYN");
        expect_seg(responder[0], ACT_DROP, DROP_TCP_INVALID, "old FIN during the reopen");
        expect_seg(responder[1], ACT_FORWARD, DROP_NONE, "SYN+ACK of the reopened connection");
        expect_seg(originator[2], ACT_FORWARD, DROP_NONE, "ACK of the reopened connection");
        expect_state(TCP_ESTABLISHED, "after the reopen during a lookup");
      end
    end
    v6 = 0;
    finish_traffic();
  endtask

  // ==========================================================================
  // Stateless zone: decisions per direction, no TCP checks
  // ==========================================================================

  function vfw_rule direction_rule(bit from_a, bit mirror);
    vfw_rule r = allow_all();
    r.proto_value = ProtoTcp;
    r.proto_mask  = 8'hff;
    r.src_value   = from_a ? a4 : b4;
    r.src_mask    = '1;
    r.dst_value   = from_a ? b4 : a4;
    r.dst_mask    = '1;
    r.mirror      = mirror;
    return r;
  endfunction

  task tcp_stateless();
    vfw_rule rules[$];
    bit      ok;
    int      denies;
    need_table(ZONE_STATELESS);

    // Slot 0 allows A to B and slot 1 B to A for A's ports up to 40,099;
    // above that B to A meets the zone's no-match drop
    rules.push_back(direction_rule(1, 1));
    rules.push_back(direction_rule(0, 1));
    rules[1].dport_hi = 16'd40099;
    load_rules(rules, ok);
    if (!ok) return;

    // Segments that a stateful zone would refuse, all forwarded by the
    // decision of their own direction
    a_port = 16'd40001;
    send_ok(seg(1, 8'h10, 1234, 5678), "A ACK as the first frame");
    send_ok(seg(0, 8'h03, 99, 0), "B SYN+FIN as its first frame");
    send_ok(seg(1, 8'h04, 1, 0), "A RST");
    send_ok(seg(1, 8'h18, 32'h8000_0000, 3, 40), "A data anywhere");
    send_ok(seg(0, 8'h00, 7, 7), "B segment with no flags");
    send_ok(seg(0, 8'h02, 1, 0), "B SYN");
    send_ok(seg(1, 8'h02, 5, 0), "A SYN");
    send_ok(seg(0, 8'h12, 9, 9), "B SYN+ACK");

    // B to A denied each time it is sent, and looked up each time, so
    // each frame sends a deny event
    a_port = 16'd40101;
    denies = env.sb.denies;
    send_ok(seg(1, 8'h10, 1, 1), "A ACK on a one-way key");
    for (int i = 0; i < 4; i++) begin
      send_drop(seg(0, 8'h10, i, 1), DROP_ACL_DENY, "B frame of the denied direction");
      send_ok(seg(1, 8'h18, 10 * i, 1, 10), "A frame between the denied ones");
    end
    env.cycles(200);
    expected++;
    if (env.sb.denies - denies != 4)
      env.fail($sformatf("%0d deny events for 4 denied frames", env.sb.denies - denies));

    // A new set that allows B to A through slot 2: the denied direction
    // had no decision stored, so its next frame takes the new rule
    rules.delete();
    rules.push_back(direction_rule(1, 1));
    rules.push_back(direction_rule(0, 1));
    rules[1].dport_hi = 16'd40099;
    rules.push_back(direction_rule(0, 1));
    load_rules(rules, ok);
    if (!ok) return;
    env.cycles(200);
    send_ok(seg(0, 8'h10, 5, 1), "B frame after the set allows it");
    send_ok(seg(0, 8'h04, 6, 1), "B RST after the set allows it");
    send_ok(seg(1, 8'h10, 7, 1), "A frame after the commit");

    // A direction whose decision was stored before the commit keeps it
    a_port = 16'd40001;
    send_ok(seg(0, 8'h10, 8, 1), "B frame with a stored decision after the commit");
    send_ok(seg(1, 8'h10, 9, 1), "A frame with a stored decision after the commit");
    finish_traffic();
  endtask

  // ==========================================================================
  // One connection on both ports at line rate, checks one to four cycles
  // apart
  // ==========================================================================

  // Frames of 60 bytes follow each other at line rate on each port, so
  // their start cycles are known once the first has started. Each frame
  // acknowledges the other side's edge as the model sees it at the frame's
  // start, so it depends on the latest update that must be visible. Data
  // segments alternate with keep-alives one below the sender's visible edge
  // and with window zero, which move nothing. A lost edge update or a window
  // taken from an old segment then shows as a refused segment.
  typedef struct {
    longint    start;
    int        port;
    bit        from_a;
    bit        keepalive;
    bit [31:0] end_seq;
  } vfw_tcp_plan_t;

  task tcp_bidir_sweep();
    int        pairs = plusarg_int("PAIRS", 400);
    bit [31:0] isn[2] = '{32'hfff0_0000, 32'h7fff_fff0};
    bit [31:0] next_seq[2];
    longint    frames_sent = 0;
    tcp_start(0);
    a_port = 16'd41001;
    open_conn(isn[1], isn[0]);
    next_seq[1] = isn[1] + 1;
    next_seq[0] = isn[0] + 1;
    send_ok(seg(0, 8'h10, next_seq[0], next_seq[1]), "B ACK replacing its SYN window");

    // Phases 0 to 3: A on port 0, B on port 1, port 1 starting 0 to 3 cycles
    // later. Phases 4 and 5: each port carries both directions at random.
    // (IPv4 first, then IPv6)
    for (int phase = 0; phase < 6; phase++) begin
      vfw_frame      lead[Ports];
      vfw_tcp_plan_t plan[$];
      vfw_frame      built[$];
      longint        start0[Ports];
      longint        millis;
      int            beats;
      bit            mixed = (phase >= 4);
      bit [31:0]     visible[2];
      int            turn[2];
      int            seen = 0;

      // The mixed phases run on an IPv6 connection of their own
      if (phase == 4) begin
        v6     = 1;
        a_port = 16'd41002;
        open_conn(isn[1], isn[0]);
        next_seq[1] = isn[1] + 1;
        next_seq[0] = isn[0] + 1;
        send_ok(seg(0, 8'h10, next_seq[0], next_seq[1]), "B ACK replacing its SYN window");
      end

      // Every frame of a phase has one length, padded, so that the pacing
      // does not depend on the mix
      frame_length = v6 ? 80 : 60;
      millis       = vfw_wire_millicycles(frame_length);
      beats        = (frame_length + 31) / 32;

      // Lead frames fix each port's pacing
      lead[0] = seg(1, 8'h10, next_seq[1], next_seq[0], 0, -1, -1, 0);
      lead[1] = seg(0, 8'h10, next_seq[0], next_seq[1], 0, -1, -1, 1);
      env.send(0, lead[0]);
      env.cycles(mixed ? phase - 4 : phase);
      env.send(1, lead[1]);
      while (lead[0].first_cycle == 0 || lead[1].first_cycle == 0) env.cycles(1);
      foreach (start0[p]) start0[p] = lead[p].first_cycle;

      for (int k = 1; k <= pairs; k++)
        for (int p = 0; p < Ports; p++) begin
          vfw_tcp_plan_t e;
          e.start  = start0[p] + (longint'(k) * millis + 999) / 1000;
          e.port   = p;
          e.from_a = mixed ? 1'($urandom_range(0, 1)) : (p == 0);
          plan.push_back(e);
        end
      plan.sort() with (item.start * 2 + item.port);

      // Build in start order. An update is visible to a frame when its last
      // beat came before the frame's first beat.
      visible = next_seq;
      foreach (plan[i]) begin
        bit       side = plan[i].from_a;
        vfw_frame f;
        while (seen < i && plan[seen].start + beats - 1 < plan[i].start) begin
          if (!plan[seen].keepalive) visible[plan[seen].from_a] = plan[seen].end_seq;
          seen++;
        end
        plan[i].keepalive = turn[side][0];
        turn[side]++;
        if (plan[i].keepalive) begin
          plan[i].end_seq = visible[side] - 1;
          f = seg(side, 8'h10, visible[side] - 1, visible[!side], 0, -1, 0, plan[i].port);
        end else begin
          plan[i].end_seq = next_seq[side] + 6;
          f = seg(side, 8'h18, next_seq[side], visible[!side], 6, -1, 16'h8000, plan[i].port);
          next_seq[side] += 6;
        end
        built.push_back(f);
      end
      foreach (built[i]) env.send(built[i].port, built[i]);
      frames_sent += built.size() + 2;
      while (!(env.rx[0].idle() && env.rx[1].idle())) env.cycles(16);
      env.cycles(200);
      $display("TCP: phase %0d, port 1 starts %0d cycles after port 0, %0d frames", phase,
               start0[1] - start0[0], built.size());

      // Pacing as planned, then every frame accepted
      foreach (built[i]) begin
        if (built[i].first_cycle != plan[i].start)
          env.fail($sformatf("phase %0d frame %0d began at %0d, planned %0d", phase, i,
                             built[i].first_cycle, plan[i].start));
        expect_seg(built[i], ACT_FORWARD, DROP_NONE, $sformatf("phase %0d frame %0d", phase, i),
                   1);
        if (env.errors > 20) break;
      end
    end
    $display("TCP: %0d frames at line rate in six phases", frames_sent);
    v6           = 0;
    frame_length = 60;
    finish_traffic();
    check_all_forwarded();
  endtask
endclass
