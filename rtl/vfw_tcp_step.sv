// ============================================================================
// vfw_tcp_step.sv : one-cycle TCP state check and update
// ============================================================================

module vfw_tcp_step
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
#(
    parameter type prep_t  = vfw_tcp_prep_t,
    parameter type state_t = vfw_tcp_state_t
) (
    input logic   seg_valid,
    input prep_t  seg,
    input state_t state,

    output logic   accept,
    output state_t next
);

  // ==========================================================================
  // Sender and receiver sides
  // ==========================================================================

  vfw_dir_state_t sender;
  vfw_dir_state_t receiver;
  logic           sender_raw;
  logic           receiver_raw;
  logic           from_originator;
  logic           from_fin_side;

  assign sender          = seg.upper ? state.upper : state.lower;
  assign receiver        = seg.upper ? state.lower : state.upper;
  assign sender_raw      = seg.upper ? state.upper_raw : state.lower_raw;
  assign receiver_raw    = seg.upper ? state.lower_raw : state.upper_raw;
  assign from_originator = seg.upper == state.orig_upper;
  assign from_fin_side   = seg.upper == state.fin_upper;

  // ==========================================================================
  // Scaled windows
  // ==========================================================================

  // A window taken from a SYN or SYN+ACK is never scaled. When scaling is not
  // in force both scales are held at zero.
  logic [SeqBits-1:0] receiver_window;
  logic [SeqBits-1:0] receiver_span;
  logic [SeqBits-1:0] sender_window;
  logic [SeqBits-1:0] sender_span;

  assign receiver_window = SeqBits'(receiver.window) << (receiver_raw ? '0 : receiver.scale);
  assign sender_window   = SeqBits'(sender.window) << (sender_raw ? '0 : sender.scale);
  assign receiver_span   = (|receiver_window[SeqBits-1:TcpWinBits]) ? receiver_window : MinWinSpan;
  assign sender_span     = (|sender_window[SeqBits-1:TcpWinBits]) ? sender_window : MinWinSpan;

  // ==========================================================================
  // Compares
  // ==========================================================================

  // Each test is the sign of one two- or three-term sum, so it costs one
  // carry tree and no full subtract ahead of a compare. Both windows stay
  // below 2^30, so a sum can only wrap when the other bound has already
  // failed.
  logic [SeqBits-1:0] top_margin;
  logic [SeqBits-1:0] bottom_margin;
  logic [SeqBits-1:0] advance;
  logic [SeqBits-1:0] ack_over;
  logic [SeqBits-1:0] ack_margin;
  logic [SeqBits-1:0] beyond;

  assign top_margin    = sender.seq_edge + receiver_window - seg.seq_end;
  assign bottom_margin = seg.seq_end + receiver_span - sender.seq_edge;
  assign advance       = sender.seq_edge - seg.seq_end;
  assign ack_over      = receiver.seq_edge - seg.ack;
  assign ack_margin    = seg.ack + sender_span - receiver.seq_edge;
  assign beyond        = sender.seq_edge - seg.seq;

  logic seq_in;
  logic seq_advanced;
  logic ack_in;
  logic ack_exact;
  logic end_same;
  logic seq_beyond;
  logic window_ok;

  assign seq_in       = !top_margin[SeqBits-1] && !bottom_margin[SeqBits-1];
  assign seq_advanced = advance[SeqBits-1];
  assign ack_in       = !ack_over[SeqBits-1] && !ack_margin[SeqBits-1];
  assign ack_exact    = seg.ack == receiver.seq_edge;
  assign end_same     = seg.seq_end == sender.seq_edge;
  assign seq_beyond   = beyond[SeqBits-1];
  assign window_ok    = seq_in && seg.has_ack && ack_in;

  // ==========================================================================
  // Segment class
  // ==========================================================================

  logic is_syn;
  logic is_syn_ack;
  logic is_ack;
  logic is_fin;
  logic is_rst;

  assign is_syn     = seg.kind == SEG_SYN;
  assign is_syn_ack = seg.kind == SEG_SYN_ACK;
  assign is_ack     = seg.kind == SEG_ACK;
  assign is_fin     = seg.kind == SEG_FIN;
  assign is_rst     = seg.kind == SEG_RST;

  // ==========================================================================
  // Updated sides
  // ==========================================================================

  // A data segment moves the edge forward only and keeps the latest window
  vfw_dir_state_t sender_data;

  always_comb begin
    sender_data          = sender;
    sender_data.seq_edge = seq_advanced ? seg.seq_end : sender.seq_edge;
    sender_data.window   = seg.window;
  end

  // A SYN starts the side from the segment alone
  vfw_dir_state_t sender_syn;
  vfw_dir_state_t empty_side;

  assign sender_syn = '{seq_edge: seg.seq_end, window: seg.window, scale: seg.wscale};
  assign empty_side = '0;

  // After a SYN+ACK, scaling is in force only when both SYNs carried the option
  logic           in_force;
  vfw_dir_state_t responder_syn;
  vfw_dir_state_t originator_kept;

  assign in_force = state.wscale_offered && seg.wscale_valid;

  always_comb begin
    responder_syn         = sender_syn;
    responder_syn.scale   = in_force ? seg.wscale : '0;
    originator_kept       = receiver;
    originator_kept.scale = in_force ? receiver.scale : '0;
  end

  // ==========================================================================
  // Transition
  // ==========================================================================

  typedef enum logic [2:0] {
    UPDATE_NONE,
    UPDATE_CREATE,
    UPDATE_RESPOND,
    UPDATE_DATA,
    UPDATE_STATE
  } update_e;

  vfw_tcp_state_e tcp_next;
  update_e        update;
  logic           tcp_accept;
  logic           closing_done;

  assign closing_done = from_fin_side && ack_exact;

  always_comb begin
    tcp_accept = 1'b0;
    tcp_next   = state.state;
    update     = UPDATE_NONE;

    if (is_rst) begin
      // Before the SYN+ACK the responder has no edge, so its RST must
      // acknowledge the SYN instead.
      if (state.state == TCP_SYN_SENT && !from_originator) begin
        tcp_accept = seg.has_ack && ack_exact;
      end else begin
        tcp_accept = seq_in && (state.state inside {TCP_SYN_SENT, TCP_SYN_RECV,
                                                    TCP_ESTABLISHED, TCP_FIN_WAIT,
                                                    TCP_CLOSING, TCP_TIME_WAIT,
                                                    TCP_CLOSED});
      end
      tcp_next = TCP_CLOSED;
      update   = UPDATE_STATE;
    end else begin
      unique case (state.state)
        TCP_NONE: begin
          tcp_accept = is_syn;
          tcp_next   = TCP_SYN_SENT;
          update     = UPDATE_CREATE;
        end
        TCP_SYN_SENT: begin
          if (from_originator) begin
            tcp_accept = is_syn && end_same;
            update     = UPDATE_NONE;
          end else begin
            tcp_accept = is_syn_ack && ack_exact;
            tcp_next   = TCP_SYN_RECV;
            update     = UPDATE_RESPOND;
          end
        end
        TCP_SYN_RECV: begin
          if (from_originator) begin
            tcp_accept = is_ack && ack_exact && seq_in;
            tcp_next   = TCP_ESTABLISHED;
            update     = UPDATE_DATA;
          end else begin
            tcp_accept = is_syn_ack && ack_exact && end_same;
            update     = UPDATE_NONE;
          end
        end
        TCP_ESTABLISHED: begin
          tcp_accept = (is_ack || is_fin) && window_ok;
          tcp_next   = is_fin ? TCP_FIN_WAIT : TCP_ESTABLISHED;
          update     = UPDATE_DATA;
        end
        TCP_FIN_WAIT: begin
          tcp_accept = (is_ack || is_fin) && window_ok;
          tcp_next   = (is_fin && !from_fin_side) ? TCP_CLOSING : TCP_FIN_WAIT;
          update     = UPDATE_DATA;
        end
        TCP_CLOSING: begin
          tcp_accept = (is_ack || is_fin) && window_ok;
          tcp_next   = closing_done ? TCP_TIME_WAIT : TCP_CLOSING;
          update     = UPDATE_DATA;
        end
        TCP_TIME_WAIT: begin
          if (is_syn) begin
            tcp_accept = from_originator && seq_beyond;
            tcp_next   = TCP_SYN_SENT;
            update     = UPDATE_CREATE;
          end else begin
            tcp_accept = (is_ack || is_fin) && window_ok;
            update     = UPDATE_DATA;
          end
        end
        default: begin
          tcp_accept = 1'b0;
        end
      endcase
    end
  end

  // A UDP or ICMP flow is established once the other direction has been seen
  vfw_tcp_state_e flow_next;
  logic           flow_accept;

  always_comb begin
    flow_accept = 1'b1;
    flow_next   = state.state;
    unique case (state.state)
      TCP_NONE:         flow_next = FLOW_NEW;
      FLOW_NEW:         flow_next = from_originator ? FLOW_NEW : FLOW_ESTABLISHED;
      FLOW_ESTABLISHED: flow_next = FLOW_ESTABLISHED;
      default:          flow_accept = 1'b0;
    endcase
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  state_t updated;

  always_comb begin
    updated = state;
    if (!seg.tcp) begin
      updated.state = flow_next;
      if (state.state == TCP_NONE) begin
        updated            = '0;
        updated.state      = FLOW_NEW;
        updated.orig_upper = seg.upper;
      end
    end else begin
      updated.state = tcp_next;
      unique case (update)
        UPDATE_CREATE: begin
          updated.orig_upper     = seg.upper;
          updated.wscale_offered = seg.wscale_valid;
          updated.fin_upper      = 1'b0;
          updated.lower_raw      = 1'b1;
          updated.upper_raw      = 1'b1;
          updated.lower          = seg.upper ? empty_side : sender_syn;
          updated.upper          = seg.upper ? sender_syn : empty_side;
        end
        UPDATE_RESPOND: begin
          updated.lower = seg.upper ? originator_kept : responder_syn;
          updated.upper = seg.upper ? responder_syn : originator_kept;
          if (seg.upper) begin
            updated.upper_raw = 1'b1;
          end else begin
            updated.lower_raw = 1'b1;
          end
        end
        UPDATE_DATA: begin
          if (seg.upper) begin
            updated.upper     = sender_data;
            updated.upper_raw = 1'b0;
          end else begin
            updated.lower     = sender_data;
            updated.lower_raw = 1'b0;
          end
          if (state.state == TCP_ESTABLISHED && seg.kind == SEG_FIN) begin
            updated.fin_upper = seg.upper;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign accept = seg.tcp ? tcp_accept : flow_accept;
  assign next   = accept ? updated : state;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_comb begin
    if (seg_valid) begin
      assert #0 (state.state inside {TCP_NONE, TCP_SYN_SENT, TCP_SYN_RECV, TCP_ESTABLISHED,
                                     TCP_FIN_WAIT, TCP_CLOSING, TCP_TIME_WAIT, TCP_CLOSED,
                                     FLOW_NEW, FLOW_ESTABLISHED})
      else $error("step: illegal state code %0d", state.state);
      assert #0 (accept || next == state)
      else $error("step: rejected segment changed the state");
      assert #0 (!accept || next.state != TCP_NONE)
      else $error("step: accepted segment left no connection");
      assert #0 (!(accept && seg.tcp) || next.state inside {TCP_SYN_SENT, TCP_SYN_RECV,
                                                            TCP_ESTABLISHED, TCP_FIN_WAIT,
                                                            TCP_CLOSING, TCP_TIME_WAIT,
                                                            TCP_CLOSED})
      else $error("step: TCP segment left a non-TCP state");
      assert #0 (!accept || next.lower.scale <= MaxScale && next.upper.scale <= MaxScale)
      else $error("step: window scale above the limit");
    end
  end
`endif

endmodule
