// ============================================================================
// tb_tcp_plan_pkg.sv : directed and random TCP segment plans
// ============================================================================

package tb_tcp_plan_pkg;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import tb_tcp_pkg::*;

  class tb_tcp_plan;

    tb_rng       rng;
    tb_tcp_model model;
    tb_op_t      ops     [$];
    int          intents;

    function new(int seed);
      rng     = new(seed);
      model   = new();
      intents = 0;
    endfunction

    // ========================================================================
    // Building blocks
    // ========================================================================

    function void load(vfw_tcp_state_t state, string name = "load");
      tb_op_t op;
      op.load          = 1;
      op.state         = state;
      op.seg           = '0;
      op.name          = name;
      op.intent        = Dc;
      op.intent_code   = Dc;
      op.intent_reopen = Dc;
      model.load(state);
      op.accept = 0;
      op.reopen = 0;
      op.next   = state;
      ops.push_back(op);
    endfunction

    function void fresh(string name);
      load('0, name);
    endfunction

    // Offer a segment. The model gives the expected verdict and state, and a
    // directed step also states the verdict it means to see.
    function void seg(string name, vfw_tcp_seg_t s, int intent = Dc, int intent_code = Dc,
                      int intent_reopen = Dc);
      tb_op_t op;
      op.load          = 0;
      op.state         = model.packed_state();
      op.seg           = s;
      op.name          = name;
      op.intent        = intent;
      op.intent_code   = intent_code;
      op.intent_reopen = intent_reopen;
      op.accept        = model.apply(s);
      op.reopen        = model.reopened;
      op.next          = model.packed_state();
      if (intent != Dc) intents++;
      if (intent_code != Dc) intents++;
      if (intent_reopen != Dc) intents++;
      ops.push_back(op);
    endfunction

    function bit [31:0] edge_of(bit side);
      return model.edge_of[side];
    endfunction

    // ========================================================================
    // Handshakes
    // ========================================================================

    // Three-way handshake from side a, leaving the connection established
    function void handshake(string name, bit a, bit [31:0] isn_a, bit [31:0] isn_b, int ws_a = -1,
                            int ws_b = -1, bit [15:0] win_a = 16'd65535,
                            bit [15:0] win_b = 16'd65535);
      bit b;
      b = !a;
      seg({name, " syn"}, make_seg(a, FlagSyn, isn_a, 0, 0, win_a, ws_a >= 0, 4'(ws_a)), 1,
          TCP_SYN_SENT);
      seg({name, " syn-ack"}, make_seg(
          b, FlagSynAck, isn_b, isn_a + 1, 0, win_b, ws_b >= 0, 4'(ws_b)), 1, TCP_SYN_RECV);
      seg({name, " ack"}, make_seg(a, FlagAck, isn_a + 1, isn_b + 1, 0, win_a), 1, TCP_ESTABLISHED);
    endfunction

    function void directed_handshakes();
      bit [31:0] isn_a;
      bit [31:0] isn_b;

      for (int a = 0; a < 2; a++) begin
        // Normal
        fresh("normal handshake");
        handshake("normal", a[0], 32'h1000_0000, 32'h8000_0000);

        // Retransmitted SYN, and SYNs that are not retransmissions
        fresh("retransmitted syn");
        isn_a = 32'h0123_4567;
        isn_b = 32'hfedc_ba98;
        seg("syn", make_seg(a[0], FlagSyn, isn_a, 0), 1, TCP_SYN_SENT);
        seg("syn again", make_seg(a[0], FlagSyn, isn_a, 0), 1, TCP_SYN_SENT);
        seg("syn other seq", make_seg(a[0], FlagSyn, isn_a + 1, 0), 0);
        seg("syn with payload", make_seg(a[0], FlagSyn, isn_a, 0, 10), 0);
        seg("ack before syn-ack", make_seg(a[0], FlagAck, isn_a + 1, 0), 0);
        seg("responder plain syn", make_seg(!a[0], FlagSyn, isn_b, 0), 0);
        seg("responder ack", make_seg(!a[0], FlagAck, isn_b, isn_a + 1), 0);

        // Wrong acks on the SYN+ACK
        seg("syn-ack acks isn", make_seg(!a[0], FlagSynAck, isn_b, isn_a), 0);
        seg("syn-ack acks isn+2", make_seg(!a[0], FlagSynAck, isn_b, isn_a + 2), 0);
        seg("syn-ack from originator", make_seg(a[0], FlagSynAck, isn_b, isn_a + 1), 0);
        seg("syn-ack", make_seg(!a[0], FlagSynAck, isn_b, isn_a + 1, 0, 16'd5000), 1, TCP_SYN_RECV);

        // Retransmitted SYN+ACK
        seg("syn-ack again", make_seg(!a[0], FlagSynAck, isn_b, isn_a + 1, 0, 16'd5000), 1,
            TCP_SYN_RECV);
        seg("syn-ack other seq", make_seg(!a[0], FlagSynAck, isn_b + 7, isn_a + 1), 0);
        seg("syn-ack other ack", make_seg(!a[0], FlagSynAck, isn_b, isn_a + 9), 0);
        seg("syn again in syn_recv", make_seg(a[0], FlagSyn, isn_a, 0), 0);
        seg("responder data early", make_seg(!a[0], FlagPshAck, isn_b + 1, isn_a + 1, 100), 0);

        // Wrong acks on the third segment
        seg("ack acks isn_b", make_seg(a[0], FlagAck, isn_a + 1, isn_b), 0);
        seg("ack acks isn_b+2", make_seg(a[0], FlagAck, isn_a + 1, isn_b + 2), 0);
        seg("ack without ack flag", make_seg(a[0], 8'h08, isn_a + 1, isn_b + 1), 0);
        seg("ack seq past window", make_seg(a[0], FlagAck, isn_a + 1 + 5000 + 1, isn_b + 1), 0);
        seg("fin in syn_recv", make_seg(a[0], FlagFinAck, isn_a + 1, isn_b + 1), 0);
        seg("ack with data", make_seg(a[0], FlagPshAck, isn_a + 1, isn_b + 1, 200), 1,
            TCP_ESTABLISHED);

        // State none
        fresh("no connection");
        seg("ack on none", make_seg(a[0], FlagAck, 5, 6), 0);
        seg("syn-ack on none", make_seg(a[0], FlagSynAck, 5, 6), 0);
        seg("rst on none", make_seg(a[0], FlagRst, 5, 0), 0);
        seg("syn+fin on none", make_seg(a[0], 8'h03, 5, 0), 0);
        seg("syn+rst on none", make_seg(a[0], 8'h06, 5, 0), 0);
        seg("syn with ack flag and fin", make_seg(a[0], 8'h13, 5, 0), 0);
        seg("syn with payload on none", make_seg(a[0], FlagSyn, 5, 0, 40), 1, TCP_SYN_SENT);
      end
    endfunction

    // ========================================================================
    // Windows
    // ========================================================================

    // Segments of side s at the four bounds of its sequence window and of
    // its acknowledgment
    function void window_bounds(string name, bit s, int payload);
      longint    w;
      longint    m;
      longint    ma;
      bit [31:0] top;
      bit [31:0] low;
      bit [31:0] ack_edge;

      w        = model.window_of(!s);
      m        = model.span_of(!s);
      ma       = model.span_of(s);
      top      = edge_of(s) + 32'(w);
      low      = edge_of(s) - 32'(m);
      ack_edge = edge_of(!s);

      seg({name, " end one past top"}, make_seg(
          s, FlagAck, top + 1 - payload, ack_edge, payload, model.win[s]), 0);
      seg({name, " end one below bottom"}, make_seg(
          s, FlagAck, low - 1 - payload, ack_edge, payload, model.win[s]), 0);
      seg({name, " ack one past edge"}, make_seg(
          s, FlagAck, edge_of(s), ack_edge + 1, 0, model.win[s]), 0);
      seg({name, " ack one below bottom"}, make_seg(
          s, FlagAck, edge_of(s), ack_edge - 32'(ma) - 1, 0, model.win[s]), 0);
      seg({name, " ack at bottom"}, make_seg(
          s, FlagAck, edge_of(s), ack_edge - 32'(ma), 0, model.win[s]), 1, TCP_ESTABLISHED);
      seg({name, " end at bottom"}, make_seg(
          s, FlagAck, low - payload, ack_edge, payload, model.win[s]), 1, TCP_ESTABLISHED);
      seg({name, " end at top"}, make_seg(s, FlagAck, top - payload, ack_edge, payload, model.win[s]
          ), 1, TCP_ESTABLISHED);
      seg({name, " edge moved"}, make_seg(s, FlagAck, top - payload, ack_edge, payload, model.win[s]
          ), 1, TCP_ESTABLISHED);
    endfunction

    function void directed_windows();
      for (int a = 0; a < 2; a++) begin
        // Without scaling: windows from the SYNs are taken unscaled
        fresh("windows unscaled");
        handshake("plain", a[0], 32'h0000_1000, 32'h4000_0000, -1, -1, 16'd3000, 16'd20000);
        window_bounds("unscaled a", a[0], 0);
        window_bounds("unscaled b", !a[0], 100);
        seg("small window", make_seg(!a[0], FlagAck, edge_of(!a[0]), edge_of(a[0]), 0, 16'd10), 1,
            TCP_ESTABLISHED);
        window_bounds("small window a", a[0], 1);

        // Only the originator offers scaling: not in force
        fresh("scaling offered once");
        handshake("one offer", a[0], 32'h7fff_fff0, 32'h8000_0010, 7, -1, 16'd1000, 16'd2000);
        seg("b big window", make_seg(!a[0], FlagAck, edge_of(!a[0]), edge_of(a[0]), 0, 16'd65535),
            1, TCP_ESTABLISHED);
        seg("a past unscaled window", make_seg(
            a[0], FlagAck, edge_of(a[0]) + 65536 - 10, edge_of(!a[0]), 10, 16'd100), 0);
        window_bounds("one offer a", a[0], 10);

        // Both offer: in force, and the SYN windows stay unscaled
        fresh("scaling in force");
        handshake("scaled", a[0], 32'hffff_f000, 32'h0000_0100, 7, 9, 16'd1000, 16'd2000);
        seg("a inside the syn-ack window", make_seg(
            a[0], FlagAck, edge_of(a[0]), edge_of(!a[0]), 2000, 16'd1000), 1, TCP_ESTABLISHED);
        seg("a past the syn-ack window", make_seg(
            a[0], FlagAck, edge_of(a[0]) + 2000 - 100, edge_of(!a[0]), 200, 16'd1000), 0);
        seg("b window scaled", make_seg(!a[0], FlagAck, edge_of(!a[0]), edge_of(a[0]), 0, 16'd65535
            ), 1, TCP_ESTABLISHED);
        window_bounds("scaled a", a[0], 1460);
        window_bounds("scaled b", !a[0], 0);
        seg("b largest scale window", make_seg(
            !a[0], FlagAck, edge_of(!a[0]), edge_of(a[0]), 0, 16'd1), 1, TCP_ESTABLISHED);
        window_bounds("tiny scaled window a", a[0], 0);

        // Largest scale on both sides, capped at 14
        fresh("scale cap");
        handshake("cap", a[0], 32'h8000_0000, 32'h7fff_ffff, 15, 14, 16'd65535, 16'd65535);
        seg("b full window", make_seg(!a[0], FlagAck, edge_of(!a[0]), edge_of(a[0]), 0, 16'd65535),
            1, TCP_ESTABLISHED);
        seg("a full window", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0]), 0, 16'd65535),
            1, TCP_ESTABLISHED);
        window_bounds("cap a", a[0], 0);
        window_bounds("cap b", !a[0], 9000);

        // Sequence wrap across zero
        fresh("wrap");
        handshake("wrap", a[0], 32'hffff_fffe, 32'hffff_ff00, 2, 2, 16'd8000, 16'd8000);
        seg("a data across zero", make_seg(
            a[0], FlagPshAck, edge_of(a[0]), edge_of(!a[0]), 1000, 16'd8000), 1, TCP_ESTABLISHED);
        seg("b data across zero", make_seg(
            !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), 1400, 16'd8000), 1, TCP_ESTABLISHED);
        seg("a old retransmission", make_seg(
            a[0], FlagPshAck, 32'hffff_ffff, edge_of(!a[0]), 500, 16'd8000), 1, TCP_ESTABLISHED);
        window_bounds("wrap a", a[0], 300);
        window_bounds("wrap b", !a[0], 0);
        seg("a half space ahead", make_seg(
            a[0], FlagAck, edge_of(a[0]) + 32'h8000_0000, edge_of(!a[0])), 0);
        seg("a half space behind", make_seg(
            a[0], FlagAck, edge_of(a[0]) + 32'h7fff_ffff, edge_of(!a[0])), 0);
      end
    endfunction

    // ========================================================================
    // Closing, reset, SYN on established, reopen
    // ========================================================================

    function void directed_closing();
      bit [31:0] fin_ack;

      for (int a = 0; a < 2; a++) begin
        for (int f = 0; f < 2; f++) begin
          bit x;
          bit y;
          x = f[0] ? !a[0] : a[0];
          y = !x;

          // FIN from x, then from y
          fresh("fin");
          handshake("fin", a[0], 32'h2222_0000, 32'h3333_0000);
          seg("x data", make_seg(x, FlagPshAck, edge_of(x), edge_of(y), 500), 1, TCP_ESTABLISHED);
          seg("x fin", make_seg(x, FlagFinAck, edge_of(x), edge_of(y)), 1, TCP_FIN_WAIT);
          seg("x fin again", make_seg(x, FlagFinAck, edge_of(x) - 1, edge_of(y)), 1, TCP_FIN_WAIT);
          seg("y data after fin", make_seg(y, FlagPshAck, edge_of(y), edge_of(x), 300), 1,
              TCP_FIN_WAIT);
          seg("y syn", make_seg(y, FlagSyn, edge_of(y), 0), 0);
          seg("y fin out of window", make_seg(y, FlagFinAck, edge_of(y) + 32'd70000, edge_of(x)),
              0);
          seg("y fin without ack flag", make_seg(y, FlagFin, edge_of(y), edge_of(x)), 0);
          seg("y fin", make_seg(y, FlagFinAck, edge_of(y), edge_of(x)), 1, TCP_CLOSING);
          seg("y ack in closing", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1, TCP_CLOSING);
          seg("x ack short of fin", make_seg(x, FlagAck, edge_of(x), edge_of(y) - 1), 1,
              TCP_CLOSING);
          seg("x ack of fin", make_seg(x, FlagAck, edge_of(x), edge_of(y)), 1, TCP_TIME_WAIT);
          seg("y ack in time_wait", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1, TCP_TIME_WAIT);
          seg("y ack far out in time_wait", make_seg(
              y, FlagAck, edge_of(y) + 32'd1_000_000, edge_of(x)), 0);

          // Reopen from time_wait
          seg("responder syn in time_wait", make_seg(!a[0], FlagSyn, edge_of(!a[0]) + 100, 0), 0);
          seg("syn-ack in time_wait", make_seg(a[0], FlagSynAck, edge_of(a[0]) + 100, 0), 0);
          seg("originator syn at edge", make_seg(a[0], FlagSyn, edge_of(a[0]), 0), 0);
          seg("originator syn behind edge", make_seg(a[0], FlagSyn, edge_of(a[0]) - 5, 0), 0);
          seg("originator syn beyond edge", make_seg(
              a[0], FlagSyn, edge_of(a[0]) + 1, 0, 0, 16'd4000, 1, 5), 1, TCP_SYN_SENT);
          seg("second syn-ack", make_seg(
              !a[0], FlagSynAck, 32'h4444_0000, edge_of(a[0]), 0, 16'd4000, 1, 6), 1, TCP_SYN_RECV);
          seg("second ack", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0]), 0, 16'd100), 1,
              TCP_ESTABLISHED);
          window_bounds("after reopen", a[0], 0);

          // Simultaneous close: the FINs cross, neither acks the other
          fresh("simultaneous close");
          handshake("sim", a[0], 32'h5555_0000, 32'h6666_0000);
          fin_ack = edge_of(x);
          seg("x fin", make_seg(x, FlagFinAck, edge_of(x), edge_of(y)), 1, TCP_FIN_WAIT);
          seg("y fin crossing", make_seg(y, FlagFinAck, edge_of(y), fin_ack), 1, TCP_CLOSING);
          seg("x acks y fin", make_seg(x, FlagAck, edge_of(x), edge_of(y)), 1, TCP_TIME_WAIT);
          seg("y acks x fin", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1, TCP_TIME_WAIT);
          seg("x fin again in time_wait", make_seg(x, FlagFinAck, edge_of(x) - 1, edge_of(y)), 1,
              TCP_TIME_WAIT);
        end

        // Reset in and out of the window
        fresh("rst established");
        handshake("rst", a[0], 32'h0000_0005, 32'hffff_fff0);
        seg("syn on established a", make_seg(a[0], FlagSyn, edge_of(a[0]), 0), 0);
        seg("syn on established b", make_seg(!a[0], FlagSyn, edge_of(!a[0]), 0), 0);
        seg("syn-ack on established", make_seg(!a[0], FlagSynAck, edge_of(!a[0]) - 1, edge_of(a[0])
            ), 0);
        seg("syn beyond edge on established", make_seg(a[0], FlagSyn, edge_of(a[0]) + 100000, 0),
            0);
        seg("rst above window", make_seg(!a[0], FlagRst, edge_of(!a[0]) + 65536, 0), 0);
        seg("rst below window", make_seg(!a[0], FlagRst, edge_of(!a[0]) - 65536, 0), 0);
        seg("rst at window bottom", make_seg(!a[0], FlagRst, edge_of(!a[0]) - 65535, 0), 1,
            TCP_CLOSED);
        seg("data after rst", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0])), 0);
        seg("responder syn after rst", make_seg(!a[0], FlagSyn, edge_of(!a[0]) + 10, 0), 0, Dc, 0);
        seg("syn at edge after rst", make_seg(a[0], FlagSyn, edge_of(a[0]), 0), 0, Dc, 0);
        seg("syn after rst", make_seg(a[0], FlagSyn, edge_of(a[0]) + 10, 0), 1, TCP_SYN_SENT, 1);
        seg("rst again", make_seg(a[0], FlagRstAck, edge_of(a[0]), edge_of(!a[0])), 1, TCP_CLOSED);

        fresh("rst syn_sent");
        seg("syn", make_seg(a[0], FlagSyn, 32'h1234_0000, 0, 0, 16'd1000, 1, 3), 1, TCP_SYN_SENT);
        seg("responder rst without ack", make_seg(!a[0], FlagRst, 32'h9999, 0), 0);
        seg("responder rst wrong ack", make_seg(!a[0], FlagRstAck, 0, 32'h1234_0000), 0);
        seg("responder rst acking syn", make_seg(!a[0], FlagRstAck, 0, 32'h1234_0001), 1,
            TCP_CLOSED);

        fresh("rst syn_sent originator");
        seg("syn", make_seg(a[0], FlagSyn, 32'h1234_0000, 0), 1, TCP_SYN_SENT);
        seg("originator rst past edge", make_seg(a[0], FlagRst, 32'h1234_0002, 0), 0);
        seg("originator rst at edge", make_seg(a[0], FlagRst, 32'h1234_0001, 0), 1, TCP_CLOSED);

        fresh("rst syn_recv");
        seg("syn", make_seg(a[0], FlagSyn, 32'h0000_0000, 0), 1, TCP_SYN_SENT);
        seg("syn-ack", make_seg(!a[0], FlagSynAck, 32'h0001_0000, 1, 0, 16'd100), 1, TCP_SYN_RECV);
        seg("originator rst past window", make_seg(a[0], FlagRst, 32'd102, 0), 0);
        seg("originator rst at top", make_seg(a[0], FlagRst, 32'd101, 0), 1, TCP_CLOSED);

        fresh("rst fin_wait");
        handshake("rst fin", a[0], 32'h0f00_0000, 32'h0e00_0000);
        seg("fin", make_seg(a[0], FlagFinAck, edge_of(a[0]), edge_of(!a[0])), 1, TCP_FIN_WAIT);
        seg("rst from fin side", make_seg(a[0], FlagRst, edge_of(a[0]), 0), 1, TCP_CLOSED);

        // Pseudo-states of UDP and ICMP
        fresh("pseudo");
        begin
          vfw_tcp_seg_t u;
          u     = make_seg(a[0], 0, 0, 0);
          u.tcp = 0;
          seg("first frame", u, 1, FLOW_NEW);
          seg("same direction", u, 1, FLOW_NEW);
          u.upper = !a[0];
          seg("other direction", u, 1, FLOW_ESTABLISHED);
          u.upper = a[0];
          seg("after reply", u, 1, FLOW_ESTABLISHED);
        end
      end
    endfunction

    // ========================================================================
    // Old retransmissions keep the window
    // ========================================================================

    // Side a's data crosses 2^32. Each window check below is accepted only
    // with the window that the rules leave in place.
    function void directed_retransmissions();
      longint wa;
      int     shift_a;
      for (int a = 0; a < 2; a++) begin
        for (int scaled = 0; scaled < 2; scaled++) begin
          shift_a = scaled ? 2 : 0;
          fresh(scaled ? "retransmission scaled" : "retransmission unscaled");
          handshake("rtx", a[0], 32'hffff_fe00, 32'h4000_0000, scaled ? 2 : -1, scaled ? 3 : -1,
                    16'd2000, 16'd6000);

          // The responder's window is still the raw SYN+ACK window
          seg("b old segment", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]) - 20, edge_of(a[0]), 10, 16'd1), 1,
              TCP_ESTABLISHED);
          seg("a one past the raw window", make_seg(
              a[0], FlagPshAck, edge_of(a[0]) + 1, edge_of(!a[0]), 6000), 0);
          seg("a data across zero to the raw window top", make_seg(
              a[0], FlagPshAck, edge_of(a[0]), edge_of(!a[0]), 6000, 16'd2000), 1, TCP_ESTABLISHED);

          // An older copy of that data, with a smaller window
          seg("a old retransmission", make_seg(
              a[0], FlagPshAck, edge_of(a[0]) - 6000, edge_of(!a[0]), 500, 16'd100), 1,
              TCP_ESTABLISHED);
          wa = 64'd2000 << shift_a;
          seg("b one past the kept window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]) + 1, edge_of(a[0]), int'(wa)), 0);
          seg("b to the top of the kept window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa), 16'd6000), 1,
              TCP_ESTABLISHED);

          // A copy that ends at the edge replaces the window
          seg("a retransmission ending at the edge", make_seg(
              a[0], FlagPshAck, edge_of(a[0]) - 300, edge_of(!a[0]), 300, 16'd50), 1,
              TCP_ESTABLISHED);
          wa = 64'd50 << shift_a;
          seg("b one past the new window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa) + 1), 0);
          seg("b to the top of the new window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa)), 1, TCP_ESTABLISHED);

          // A pure ACK behind the edge keeps the window, one at the edge takes it
          seg("a old pure ack", make_seg(
              a[0], FlagAck, edge_of(a[0]) - 1, edge_of(!a[0]), 0, 16'd3000), 1, TCP_ESTABLISHED);
          seg("b still held to the small window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa) + 1), 0);
          seg("a pure ack at the edge", make_seg(
              a[0], FlagAck, edge_of(a[0]), edge_of(!a[0]), 0, 16'd3000), 1, TCP_ESTABLISHED);
          wa = 64'd3000 << shift_a;
          seg("b to the top of the ack window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa)), 1, TCP_ESTABLISHED);

          // An old FIN-less copy in fin_wait keeps the window too
          seg("a fin", make_seg(a[0], FlagFinAck, edge_of(a[0]), edge_of(!a[0]), 0, 16'd10), 1,
              TCP_FIN_WAIT);
          seg("a old data after its fin", make_seg(
              a[0], FlagPshAck, edge_of(a[0]) - 200, edge_of(!a[0]), 100, 16'd3000), 1,
              TCP_FIN_WAIT);
          wa = 64'd10 << shift_a;
          seg("b one past the fin window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa) + 1), 0);
          seg("b to the top of the fin window", make_seg(
              !a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), int'(wa)), 1, TCP_FIN_WAIT);
        end
      end
    endfunction

    // ========================================================================
    // Data past a side's own FIN
    // ========================================================================

    // The first FIN takes the last sequence number below 2^32, so the edge
    // after it is zero.
    function void directed_past_fin();
      bit [31:0] isn_a;
      bit [31:0] isn_b;
      bit [31:0] fin_ack;
      for (int a = 0; a < 2; a++) begin
        for (int f = 0; f < 2; f++) begin
          bit x;
          bit y;
          x     = f[0] ? !a[0] : a[0];
          y     = !x;
          isn_a = (x == a[0]) ? 32'hffff_fffe : 32'h0123_0000;
          isn_b = (x == a[0]) ? 32'h0123_0000 : 32'hffff_fffe;

          // FIN from x, then from y
          fresh("past fin");
          handshake("past fin", a[0], isn_a, isn_b, a ? 5 : -1, a ? 5 : -1);
          seg("x fin at the top of the space", make_seg(x, FlagFinAck, edge_of(x), edge_of(y)), 1,
              TCP_FIN_WAIT);
          seg("x data past own fin", make_seg(x, FlagPshAck, edge_of(x), edge_of(y), 10), 0);
          seg("x data across own fin", make_seg(x, FlagPshAck, edge_of(x) - 1, edge_of(y), 5), 0);
          seg("x second fin past the first", make_seg(x, FlagFinAck, edge_of(x), edge_of(y)), 0);
          seg("x ack at own fin", make_seg(x, FlagAck, edge_of(x), edge_of(y)), 1, TCP_FIN_WAIT);
          seg("x fin again", make_seg(x, FlagFinAck, edge_of(x) - 1, edge_of(y)), 1, TCP_FIN_WAIT);
          seg("x old data below own fin", make_seg(x, FlagPshAck, edge_of(x) - 21, edge_of(y), 20),
              1, TCP_FIN_WAIT);
          seg("y data before its fin", make_seg(y, FlagPshAck, edge_of(y), edge_of(x), 300), 1,
              TCP_FIN_WAIT);
          seg("y fin", make_seg(y, FlagFinAck, edge_of(y), edge_of(x)), 1, TCP_CLOSING);
          seg("y data past own fin in closing", make_seg(y, FlagPshAck, edge_of(y), edge_of(x), 1),
              0);
          seg("x data past own fin in closing", make_seg(x, FlagPshAck, edge_of(x), edge_of(y), 1),
              0);
          seg("y ack at own fin in closing", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1,
              TCP_CLOSING);
          seg("x ack of y fin", make_seg(x, FlagAck, edge_of(x), edge_of(y)), 1, TCP_TIME_WAIT);
          seg("x data past fin in time_wait", make_seg(x, FlagPshAck, edge_of(x), edge_of(y), 1),
              0);
          seg("y data past fin in time_wait", make_seg(y, FlagPshAck, edge_of(y), edge_of(x), 1),
              0);
          seg("y fin past own fin in time_wait", make_seg(y, FlagFinAck, edge_of(y), edge_of(x)),
              0);
          seg("y ack in time_wait", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1, TCP_TIME_WAIT);

          // Simultaneous close
          fresh("past fin simultaneous");
          handshake("past fin sim", a[0], isn_a, isn_b, a ? 5 : -1, a ? 5 : -1);
          fin_ack = edge_of(x);
          seg("x fin", make_seg(x, FlagFinAck, edge_of(x), edge_of(y)), 1, TCP_FIN_WAIT);
          seg("y fin crossing", make_seg(y, FlagFinAck, edge_of(y), fin_ack), 1, TCP_CLOSING);
          seg("x data past own fin", make_seg(x, FlagPshAck, edge_of(x), edge_of(y), 100), 0);
          seg("y data past own fin", make_seg(y, FlagPshAck, edge_of(y), edge_of(x), 100), 0);
          seg("y ack of x fin", make_seg(y, FlagAck, edge_of(y), edge_of(x)), 1, TCP_CLOSING);
          seg("x ack of y fin", make_seg(x, FlagAck, edge_of(x), edge_of(y)), 1, TCP_TIME_WAIT);
          seg("x data past own fin in time_wait", make_seg(
              x, FlagPshAck, edge_of(x), edge_of(y), 100), 0);
          seg("y data past own fin in time_wait", make_seg(
              y, FlagPshAck, edge_of(y), edge_of(x), 100), 0);
          seg("y fin again in time_wait", make_seg(y, FlagFinAck, edge_of(y) - 1, edge_of(x)), 1,
              TCP_TIME_WAIT);
        end
      end
    endfunction

    // ========================================================================
    // Reopen
    // ========================================================================

    // Close by FINs from x and then from the other side
    function void close_by(bit x);
      seg("close fin", make_seg(x, FlagFinAck, edge_of(x), edge_of(!x)), 1, TCP_FIN_WAIT);
      seg("close fin back", make_seg(!x, FlagFinAck, edge_of(!x), edge_of(x)), 1, TCP_CLOSING);
      seg("close last ack", make_seg(x, FlagAck, edge_of(x), edge_of(!x)), 1, TCP_TIME_WAIT);
    endfunction

    // Plain SYNs that must not reopen: the responder's, and the originator's
    // at, behind or half the space past its edge. Other SYN forms never do.
    function void syns_refused(string state_name, bit a);
      seg({"responder syn beyond in ", state_name}, make_seg(!a, FlagSyn, edge_of(!a) + 1000, 0), 0,
          Dc, 0);
      seg({"syn at edge in ", state_name}, make_seg(a, FlagSyn, edge_of(a), 0), 0, Dc, 0);
      seg({"syn behind edge in ", state_name}, make_seg(a, FlagSyn, edge_of(a) - 1, 0), 0, Dc, 0);
      seg({"syn half the space past edge in ", state_name}, make_seg(
          a, FlagSyn, edge_of(a) + 32'h8000_0000, 0), 0, Dc, 0);
      seg({"syn-ack beyond in ", state_name}, make_seg(a, FlagSynAck, edge_of(a) + 1000, edge_of(!a)
          ), 0, Dc, 0);
      seg({"syn with fin beyond in ", state_name}, make_seg(a, 8'h03, edge_of(a) + 1000, 0), 0, Dc,
          0);
    endfunction

    function void directed_reopen();
      for (int a = 0; a < 2; a++) begin
        // From time_wait, at both ends of the allowed distance
        fresh("reopen time_wait");
        handshake("reopen tw", a[0], 32'h3000_0000, 32'h9000_0000);
        seg("syn beyond on established", make_seg(a[0], FlagSyn, edge_of(a[0]) + 1000, 0), 0, Dc,
            0);
        seg("a fin", make_seg(a[0], FlagFinAck, edge_of(a[0]), edge_of(!a[0])), 1, TCP_FIN_WAIT);
        seg("syn beyond in fin_wait", make_seg(a[0], FlagSyn, edge_of(a[0]) + 1000, 0), 0, Dc, 0);
        seg("b fin", make_seg(!a[0], FlagFinAck, edge_of(!a[0]), edge_of(a[0])), 1, TCP_CLOSING);
        seg("syn beyond in closing", make_seg(a[0], FlagSyn, edge_of(a[0]) + 1000, 0), 0, Dc, 0);
        seg("a ack of b fin", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0])), 1,
            TCP_TIME_WAIT);
        syns_refused("time_wait", a[0]);
        seg("syn just under half the space past edge", make_seg(
            a[0], FlagSyn, edge_of(a[0]) + 32'h7fff_ffff, 0, 0, 16'd1000, 1, 4), 1, TCP_SYN_SENT,
            1);
        seg("syn again after reopen", make_seg(
            a[0], FlagSyn, edge_of(a[0]) - 1, 0, 0, 16'd1000, 1, 4), 1, TCP_SYN_SENT, 0);

        // From closed, across 2^32
        fresh("reopen closed");
        handshake("reopen closed", a[0], 32'hffff_ffe0, 32'h0000_7000);
        seg("b rst", make_seg(!a[0], FlagRst, edge_of(!a[0]), 0), 1, TCP_CLOSED);
        syns_refused("closed", a[0]);
        seg("syn across zero in closed", make_seg(a[0], FlagSyn, 32'h0000_0010, 0), 1, TCP_SYN_SENT,
            1);
        seg("syn-ack after reopen", make_seg(!a[0], FlagSynAck, 32'h0bad_0000, 32'h0000_0011), 1,
            TCP_SYN_RECV, 0);
        seg("ack after reopen", make_seg(a[0], FlagAck, 32'h0000_0011, 32'h0bad_0001), 1,
            TCP_ESTABLISHED, 0);

        // From closed straight after the SYN, at the smallest distance
        fresh("reopen after refused syn");
        seg("syn", make_seg(a[0], FlagSyn, 32'h5000_0000, 0), 1, TCP_SYN_SENT, 0);
        seg("syn other seq in syn_sent", make_seg(a[0], FlagSyn, 32'h5000_0100, 0), 0, Dc, 0);
        seg("responder rst acking syn", make_seg(!a[0], FlagRstAck, 0, 32'h5000_0001), 1,
            TCP_CLOSED, 0);
        seg("syn one past edge", make_seg(a[0], FlagSyn, 32'h5000_0002, 0), 1, TCP_SYN_SENT, 1);

        // A first SYN is a new connection, not a reopen
        fresh("first syn");
        seg("first syn", make_seg(a[0], FlagSyn, 32'h0000_0000, 0), 1, TCP_SYN_SENT, 0);
      end
    endfunction

    // ========================================================================
    // Segments that rely on the update of the one just before
    // ========================================================================

    // Driven with no idle cycle, each segment below is accepted only if the
    // update of the previous one was forwarded to it.
    function void directed_back_to_back();
      bit [31:0] ack_of_data;
      for (int a = 0; a < 2; a++) begin
        fresh("back to back");
        handshake("b2b", a[0], 32'h0abc_0000, 32'h0def_0000);
        seg("a data", make_seg(a[0], FlagPshAck, edge_of(a[0]), edge_of(!a[0]), 1000), 1,
            TCP_ESTABLISHED);
        seg("b acks a data", make_seg(!a[0], FlagAck, edge_of(!a[0]), edge_of(a[0])), 1,
            TCP_ESTABLISHED);
        ack_of_data = edge_of(a[0]);
        seg("b window to zero", make_seg(!a[0], FlagAck, edge_of(!a[0]), ack_of_data, 0, 16'd0), 1,
            TCP_ESTABLISHED);
        seg("a data into zero window", make_seg(a[0], FlagPshAck, edge_of(a[0]), edge_of(!a[0]), 1),
            0);
        seg("b window open", make_seg(!a[0], FlagAck, edge_of(!a[0]), ack_of_data, 0, 16'd10), 1,
            TCP_ESTABLISHED);
        seg("a data into open window", make_seg(a[0], FlagPshAck, edge_of(a[0]), edge_of(!a[0]), 10
            ), 1, TCP_ESTABLISHED);
        seg("a fin", make_seg(a[0], FlagFinAck, edge_of(a[0]), edge_of(!a[0])), 1, TCP_FIN_WAIT);
        seg("b fin", make_seg(!a[0], FlagFinAck, edge_of(!a[0]), edge_of(a[0])), 1, TCP_CLOSING);
        seg("a acks b fin", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0])), 1,
            TCP_TIME_WAIT);
        seg("a syn beyond", make_seg(a[0], FlagSyn, edge_of(a[0]) + 1000, 0), 1, TCP_SYN_SENT);
        seg("b syn-ack", make_seg(!a[0], FlagSynAck, 32'h0111_0000, edge_of(a[0])), 1,
            TCP_SYN_RECV);
        seg("a ack", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0])), 1, TCP_ESTABLISHED);
        seg("b data", make_seg(!a[0], FlagPshAck, edge_of(!a[0]), edge_of(a[0]), 700), 1,
            TCP_ESTABLISHED);
        seg("b rst at new edge", make_seg(!a[0], FlagRst, edge_of(!a[0]), 0), 1, TCP_CLOSED);
        seg("a data after rst", make_seg(a[0], FlagAck, edge_of(a[0]), edge_of(!a[0])), 0);
      end
    endfunction

    // ========================================================================
    // Random connections with corruption
    // ========================================================================

    // Two endpoints that keep to TCP, whose segments are now and then
    // corrupted or replayed
    function void random_connections(int count, int corrupt_percent);
      bit           [31:0] nxt      [2];
      bit           [15:0] win      [2];
      int                  ws       [2];
      bit           [31:0] isn      [2];
      vfw_tcp_seg_t        history  [$];
      vfw_tcp_seg_t        s;
      bit                  a;
      int                  segments;

      for (int c = 0; c < count; c++) begin
        fresh("random connection");
        a = rng.chance(50);
        for (int i = 0; i < 2; i++) begin
          isn[i] = rng.chance(20) ? (32'hffff_ffff - 32'(rng.range(0, 5000))) : rng.word();
          win[i] = 16'(rng.range(0, 65535));
          ws[i]  = rng.chance(60) ? int'(rng.range(0, 15)) : -1;
        end

        // Handshake, with a retransmission now and then
        history.delete();
        s = make_seg(a, FlagSyn, isn[a], 0, 0, win[a], ws[a] >= 0, 4'(ws[a]));
        emit(s, corrupt_percent, history);
        if (rng.chance(20)) emit(s, corrupt_percent, history);
        s = make_seg(!a, FlagSynAck, isn[!a], isn[a] + 1, 0, win[!a], ws[!a] >= 0, 4'(ws[!a]));
        emit(s, corrupt_percent, history);
        if (rng.chance(20)) emit(s, corrupt_percent, history);
        nxt[a] = isn[a] + 1;
        nxt[!a] = isn[!a] + 1;
        s = make_seg(a, FlagAck, nxt[a], nxt[!a], 0, win[a]);
        emit(s, corrupt_percent, history);

        // Data both ways within the peer's window
        segments = int'(rng.range(2, 30));
        for (int k = 0; k < segments; k++) begin
          bit     x;
          longint room;
          int     payload;
          x       = rng.chance(50);
          room    = model.window_of(!x);
          payload = int'(rng.range(0, (room < 1460) ? room : 1460));
          win[x]  = 16'(rng.range(1, 65535));
          s       = make_seg(x, FlagPshAck, nxt[x], nxt[!x], payload, win[x]);
          emit(s, corrupt_percent, history);
          nxt[x] += 32'(payload);

          // Now and then an old copy behind the edge, with another window
          if (payload > 1 && rng.chance(15)) begin
            s = make_seg(x, FlagPshAck, nxt[x] - 32'(payload), nxt[!x], payload - 1,
                         16'(rng.range(0, 65535)));
            emit(s, corrupt_percent, history);
          end
        end

        // Close by FINs, crossing FINs or a reset, and sometimes reopen
        case (rng.range(
            0, 2
        ))
          0: begin
            bit x;
            x = rng.chance(50);
            emit(make_seg(x, FlagFinAck, nxt[x], nxt[!x], 0, win[x]), corrupt_percent, history);
            nxt[x] += 1;
            if (rng.chance(30)) begin
              emit(make_seg(x, FlagPshAck, nxt[x], nxt[!x], int'(rng.range(1, 100)), win[x]),
                   corrupt_percent, history);
            end
            emit(make_seg(!x, FlagAck, nxt[!x], nxt[x], 0, win[!x]), corrupt_percent, history);
            emit(make_seg(!x, FlagFinAck, nxt[!x], nxt[x], 0, win[!x]), corrupt_percent, history);
            nxt[!x] += 1;
            emit(make_seg(x, FlagAck, nxt[x], nxt[!x], 0, win[x]), corrupt_percent, history);
          end
          1: begin
            emit(make_seg(0, FlagFinAck, nxt[0], nxt[1], 0, win[0]), corrupt_percent, history);
            emit(make_seg(1, FlagFinAck, nxt[1], nxt[0], 0, win[1]), corrupt_percent, history);
            nxt[0] += 1;
            nxt[1] += 1;
            emit(make_seg(0, FlagAck, nxt[0], nxt[1], 0, win[0]), corrupt_percent, history);
            emit(make_seg(1, FlagAck, nxt[1], nxt[0], 0, win[1]), corrupt_percent, history);
          end
          default: begin
            bit x;
            x = rng.chance(50);
            emit(make_seg(x, FlagRst, nxt[x], 0, 0, 0), corrupt_percent, history);
          end
        endcase
        if (rng.chance(40)) begin
          s = make_seg(a, FlagSyn, nxt[a] + 32'(rng.range(0, 100000)), 0, 0, win[a], 1, 4'd3);
          emit(s, corrupt_percent, history);
          emit(make_seg(!a, FlagSynAck, rng.word(), s.seq + 1, 0, win[!a], 1, 4'd2),
               corrupt_percent, history);
        end
      end
    endfunction

    // Offer a segment, corrupted or replaced by an old one at times
    function void emit(vfw_tcp_seg_t s, int corrupt_percent, ref vfw_tcp_seg_t history[$]);
      vfw_tcp_seg_t c;
      c = s;
      if (rng.chance(corrupt_percent)) begin
        case (rng.range(
            0, 8
        ))
          0: c.flags = 8'(rng.range(0, 255));
          1: c.seq = c.seq + 32'(rng.range(-100000, 100000));
          2: c.ack = c.ack + 32'(rng.range(-100000, 100000));
          3: c.upper = !c.upper;
          4: c.seq = rng.word();
          5: c.payload_len = FrameLenBits'(rng.range(0, 9000));
          6: c.flags = c.flags ^ (8'h01 << rng.range(0, 4));
          7: begin
            int pick;
            pick = int'(rng.range(0, history.size()));
            if (pick < history.size()) c = history[pick];
          end
          default: c.ack = rng.word();
        endcase
      end
      history.push_back(s);
      seg("random", c);
    endfunction

    // ========================================================================
    // Random states
    // ========================================================================

    // Any legal state against a segment placed near its edges
    function void random_states(int count);
      vfw_tcp_state_t st;
      vfw_tcp_seg_t   s;
      bit             x;
      longint         offset;
      for (int i = 0; i < count; i++) begin
        st                = '0;
        st.state          = vfw_tcp_state_e'(rng.range(0, 9));
        st.orig_upper     = rng.chance(50);
        st.wscale_offered = rng.chance(50);
        st.fin_upper      = rng.chance(50);
        st.lower_raw      = rng.chance(30);
        st.upper_raw      = rng.chance(30);
        st.lower.seq_edge = rng.chance(20) ? 32'hffff_ffff - 32'(rng.range(0, 70000)) : rng.word();
        st.upper.seq_edge = rng.chance(20) ? 32'(rng.range(0, 70000)) : rng.word();
        st.lower.window   = 16'(rng.chance(10) ? rng.range(0, 3) : rng.range(0, 65535));
        st.upper.window   = 16'(rng.chance(10) ? rng.range(65532, 65535) : rng.range(0, 65535));
        st.lower.scale    = 4'(rng.range(0, 14));
        st.upper.scale    = 4'(rng.range(0, 14));
        load(st, "random state");

        for (int k = 0; k < 3; k++) begin
          x = rng.chance(50);
          s = make_seg(
              x,
              8'(rng.range(
                  0, 255
              )),
              0,
              0,
              int'(rng.range(
                  0, 2
              ) == 0 ? rng.range(
                  0, 9000
              ) : 0),
              16'(rng.range(
                  0, 65535
              )),
              rng.chance(
                  50
              ),
              4'(rng.range(
                  0, 15))
          );
          // Common flag sets most of the time
          case (rng.range(
              0, 9
          ))
            0: s.flags = FlagSyn;
            1: s.flags = FlagSynAck;
            2, 3: s.flags = FlagAck;
            4: s.flags = FlagFinAck;
            5: s.flags = FlagRst;
            6: s.flags = FlagRstAck;
            default: ;
          endcase
          s.tcp = !rng.chance(10);
          offset = rng.chance(50) ?
              rng.range(-70000, 70000) : (longint'(model.window_of(!x)) + rng.range(-3, 3));
          s.seq = model.edge_of[x] + 32'(offset) - 32'(s.payload_len);
          if (rng.chance(30))
            s.seq = model.edge_of[x] - 32'(model.span_of(!x)) + 32'(rng.range(-3, 3));
          if (rng.chance(15)) s.seq = model.edge_of[x] - 1;
          s.ack = model.edge_of[!x] -
              32'(rng.chance(50) ? rng.range(-3, 3) : model.span_of(x) + rng.range(-3, 3));
          if (rng.chance(25)) s.ack = model.edge_of[!x];
          seg("random state segment", s);
        end
      end
    endfunction

  endclass

endpackage
