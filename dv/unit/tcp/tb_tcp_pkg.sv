// ============================================================================
// tb_tcp_pkg.sv : TCP tracking reference model and stimulus
// ============================================================================

package tb_tcp_pkg;

  import vfw_pkg::*;
  import vfw_tcp_pkg::*;

  localparam int Watchdog = 400000;
  localparam longint MinSpan = 65535;
  localparam int Dc = -1;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // A generator of its own keeps every simulator on the same stream
  class tb_rng;

    bit [63:0] s;

    function new(int seed);
      s = 64'h9e37_79b9_7f4a_7c15 ^ (64'(seed) * 64'h0000_0100_0000_01b3);
      if (s == 0) s = 1;
      void'(next());
    endfunction

    function bit [63:0] next();
      s ^= s << 13;
      s ^= s >> 7;
      s ^= s << 17;
      return s;
    endfunction

    function bit [31:0] word();
      return next() >> 32;
    endfunction

    // Uniform in [lo, hi]
    function longint range(longint lo, longint hi);
      return lo + longint'(next() % 64'(hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

  endclass

  // ==========================================================================
  // Reference model of the connection
  // ==========================================================================

  // Sides are indexed 0 for the lower and 1 for the upper endpoint
  class tb_tcp_model;

    vfw_tcp_state_e        code;
    bit                    orig;
    bit                    offered;
    bit                    fin_side;
    bit             [31:0] edge_of                                           [2];
    bit             [15:0] win                                               [2];
    bit             [ 3:0] scale                                             [2];
    bit                    raw                                               [2];
    bit                    reopened;  // last segment reopened the connection

    function new();
      clear();
    endfunction

    function void clear();
      code     = TCP_NONE;
      reopened = 0;
      orig     = 0;
      offered  = 0;
      fin_side = 0;
      for (int i = 0; i < 2; i++) begin
        edge_of[i] = 0;
        win[i]     = 0;
        scale[i]   = 0;
        raw[i]     = 0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Conversion to and from the packed form
    // ------------------------------------------------------------------------

    function vfw_tcp_state_t packed_state();
      vfw_tcp_state_t p;
      p.state          = code;
      p.orig_upper     = orig;
      p.wscale_offered = offered;
      p.fin_upper      = fin_side;
      p.lower_raw      = raw[0];
      p.upper_raw      = raw[1];
      p.lower.seq_edge = edge_of[0];
      p.lower.window   = win[0];
      p.lower.scale    = scale[0];
      p.upper.seq_edge = edge_of[1];
      p.upper.window   = win[1];
      p.upper.scale    = scale[1];
      return p;
    endfunction

    function void load(vfw_tcp_state_t p);
      code       = p.state;
      orig       = p.orig_upper;
      offered    = p.wscale_offered;
      fin_side   = p.fin_upper;
      raw[0]     = p.lower_raw;
      raw[1]     = p.upper_raw;
      edge_of[0] = p.lower.seq_edge;
      win[0]     = p.lower.window;
      scale[0]   = p.lower.scale;
      edge_of[1] = p.upper.seq_edge;
      win[1]     = p.upper.window;
      scale[1]   = p.upper.scale;
    endfunction

    // ------------------------------------------------------------------------
    // Arithmetic modulo 2^32
    // ------------------------------------------------------------------------

    static function longint distance(bit [31:0] a, bit [31:0] b);
      bit [31:0] d;
      d = a - b;
      return longint'($signed(d));
    endfunction

    // Scaled window that side i advertised
    function longint window_of(int i);
      if (raw[i]) return longint'(win[i]);
      return longint'(win[i]) << scale[i];
    endfunction

    function longint span_of(int i);
      longint w;
      w = window_of(i);
      return (w > MinSpan) ? w : MinSpan;
    endfunction

    // Sender s: its end against its own edge and the peer's window
    function bit seq_fits(int s, bit [31:0] seg_end);
      longint d;
      d = distance(seg_end, edge_of[s]);
      return (d <= window_of(1 - s)) && (d >= -span_of(1 - s));
    endfunction

    // Sender s: its ack against the peer's edge and its own window
    function bit ack_fits(int s, bit [31:0] ack);
      longint d;
      d = distance(ack, edge_of[1-s]);
      return (d <= 0) && (d >= -span_of(s));
    endfunction

    // ------------------------------------------------------------------------
    // Updates
    // ------------------------------------------------------------------------

    function void open(int s, bit [31:0] seg_end, vfw_tcp_seg_t seg, bit [3:0] shift);
      code         = TCP_SYN_SENT;
      orig         = s[0];
      offered      = seg.wscale_valid;
      fin_side     = 0;
      edge_of[s]   = seg_end;
      win[s]       = seg.window;
      scale[s]     = shift;
      raw[s]       = 1;
      edge_of[1-s] = 0;
      win[1-s]     = 0;
      scale[1-s]   = 0;
      raw[1-s]     = 1;
    endfunction

    // An end short of the edge is an old retransmission. It moves nothing and
    // leaves the window, and with it the unscaled mark of a SYN window.
    function void advance(int s, bit [31:0] seg_end, bit [15:0] window);
      longint d;
      d = distance(seg_end, edge_of[s]);
      if (d > 0) edge_of[s] = seg_end;
      if (d >= 0) begin
        win[s] = window;
        raw[s] = 0;
      end
    endfunction

    // A side has sent its FIN in fin_wait when it is the first FIN's side,
    // and in closing and time_wait always
    function bit sent_fin(int s);
      if (code == TCP_CLOSING || code == TCP_TIME_WAIT) return 1;
      return code == TCP_FIN_WAIT && s[0] == fin_side;
    endfunction

    // Rule 10: a sequence 1 to 2^31 - 1 past the originator's edge
    function bit beyond_edge(int s, bit [31:0] seq);
      bit [31:0] d;
      d = seq - edge_of[s];
      return d >= 32'd1 && d <= 32'h7fff_ffff;
    endfunction

    // ------------------------------------------------------------------------
    // One segment: returns the verdict and applies the update when accepted
    // ------------------------------------------------------------------------

    function bit apply(vfw_tcp_seg_t seg);
      bit        syn;
      bit        ackf;
      bit        rstf;
      bit        finf;
      bit [31:0] seg_end;
      bit [ 3:0] shift;
      bit        plain_syn;
      bit        syn_ack;
      bit        data;
      bit        fin_data;
      int        s;
      int        r;
      bit        by_orig;
      bit        ok;

      s        = seg.upper;
      r        = 1 - s;
      by_orig  = (seg.upper == orig);
      reopened = 0;

      if (!seg.tcp) begin
        case (code)
          TCP_NONE: begin
            clear();
            code = FLOW_NEW;
            orig = seg.upper;
            return 1;
          end
          FLOW_NEW: begin
            if (!by_orig) code = FLOW_ESTABLISHED;
            return 1;
          end
          FLOW_ESTABLISHED: return 1;
          default: return 0;
        endcase
      end

      syn       = seg.flags[TcpSyn];
      ackf      = seg.flags[TcpAck];
      rstf      = seg.flags[TcpRst];
      finf      = seg.flags[TcpFin];
      seg_end   = seg.seq + 32'(seg.payload_len) + 32'(syn) + 32'(finf);
      shift     = !seg.wscale_valid ? 4'd0 : (seg.wscale > 14) ? 4'd14 : seg.wscale;
      plain_syn = syn && !ackf && !rstf && !finf;
      syn_ack   = syn && ackf && !rstf && !finf;
      data      = ackf && !syn && !rstf && !finf;
      fin_data  = ackf && finf && !syn && !rstf;

      // Reset
      if (rstf) begin
        if (code == TCP_NONE || code == FLOW_NEW || code == FLOW_ESTABLISHED || code > FLOW_ESTABLISHED)
          return 0;
        if (code == TCP_SYN_SENT && !by_orig) ok = ackf && (seg.ack == edge_of[r]);
        else ok = seq_fits(s, seg_end);
        if (ok) code = TCP_CLOSED;
        return ok;
      end

      case (code)

        TCP_NONE: begin
          if (!plain_syn) return 0;
          open(s, seg_end, seg, shift);
          return 1;
        end

        TCP_SYN_SENT: begin
          if (by_orig) return plain_syn && (seg_end == edge_of[s]);
          if (!(syn_ack && seg.ack == edge_of[r])) return 0;
          code       = TCP_SYN_RECV;
          edge_of[s] = seg_end;
          win[s]     = seg.window;
          raw[s]     = 1;
          if (offered && seg.wscale_valid) begin
            scale[s] = shift;
          end else begin
            scale[s] = 0;
            scale[r] = 0;
          end
          return 1;
        end

        TCP_SYN_RECV: begin
          if (!by_orig) return syn_ack && (seg_end == edge_of[s]) && (seg.ack == edge_of[r]);
          if (!(data && seg.ack == edge_of[r] && seq_fits(s, seg_end))) return 0;
          code = TCP_ESTABLISHED;
          advance(s, seg_end, seg.window);
          return 1;
        end

        TCP_CLOSED: begin
          if (!(plain_syn && by_orig && beyond_edge(s, seg.seq))) return 0;
          open(s, seg_end, seg, shift);
          reopened = 1;
          return 1;
        end

        TCP_ESTABLISHED, TCP_FIN_WAIT, TCP_CLOSING, TCP_TIME_WAIT: begin
          if (code == TCP_TIME_WAIT && plain_syn) begin
            if (!(by_orig && beyond_edge(s, seg.seq))) return 0;
            open(s, seg_end, seg, shift);
            reopened = 1;
            return 1;
          end
          if (!(data || fin_data)) return 0;
          if (!(seq_fits(s, seg_end) && ack_fits(s, seg.ack))) return 0;
          if (sent_fin(s) && distance(seg_end, edge_of[s]) > 0) return 0;
          if (code == TCP_ESTABLISHED && fin_data) begin
            code     = TCP_FIN_WAIT;
            fin_side = seg.upper;
          end else if (code == TCP_FIN_WAIT && fin_data && seg.upper != fin_side) begin
            code = TCP_CLOSING;
          end else if (code == TCP_CLOSING && seg.upper == fin_side && seg.ack == edge_of[r]) begin
            code = TCP_TIME_WAIT;
          end
          advance(s, seg_end, seg.window);
          return 1;
        end

        default: return 0;

      endcase
    endfunction

  endclass

  // ==========================================================================
  // Operations offered to the pipeline
  // ==========================================================================

  typedef struct {
    bit             load;           // replace the connection state
    vfw_tcp_state_t state;          // state to load
    vfw_tcp_seg_t   seg;
    string          name;
    int             intent;         // accept the test means to see, or Dc
    int             intent_code;
    int             intent_reopen;
    bit             accept;         // from the model
    bit             reopen;         // from the model
    vfw_tcp_state_t next;           // from the model
  } tb_op_t;

  function automatic vfw_tcp_seg_t make_seg(
      bit upper, bit [7:0] flags, bit [31:0] seq, bit [31:0] ack, int payload = 0,
      bit [15:0] window = 16'hffff, bit wscale_valid = 0, bit [3:0] wscale = 0);
    vfw_tcp_seg_t seg;
    seg.tcp          = 1;
    seg.upper        = upper;
    seg.flags        = flags;
    seg.seq          = seq;
    seg.ack          = ack;
    seg.window       = window;
    seg.wscale_valid = wscale_valid;
    seg.wscale       = wscale;
    seg.payload_len  = FrameLenBits'(payload);
    return seg;
  endfunction

  localparam bit [7:0] FlagSyn = 8'h02;
  localparam bit [7:0] FlagSynAck = 8'h12;
  localparam bit [7:0] FlagAck = 8'h10;
  localparam bit [7:0] FlagPshAck = 8'h18;
  localparam bit [7:0] FlagFinAck = 8'h11;
  localparam bit [7:0] FlagRst = 8'h04;
  localparam bit [7:0] FlagRstAck = 8'h14;
  localparam bit [7:0] FlagFin = 8'h01;

endpackage
