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
    input logic clk,
    input logic rst_n,

    input logic   seg_valid,
    input prep_t  seg,
    input state_t state,

    output logic   accept,
    output logic   reopen,
    output state_t next
);

  // ==========================================================================
  // State decode
  // ==========================================================================

  logic in_none;
  logic in_syn_sent;
  logic in_syn_recv;
  logic in_established;
  logic in_fin_wait;
  logic in_closing;
  logic in_time_wait;
  logic in_closed;
  logic in_flow_new;
  logic in_flow_established;
  logic in_tcp;
  logic in_open;

  assign in_none             = state.state == TCP_NONE;
  assign in_syn_sent         = state.state == TCP_SYN_SENT;
  assign in_syn_recv         = state.state == TCP_SYN_RECV;
  assign in_established      = state.state == TCP_ESTABLISHED;
  assign in_fin_wait         = state.state == TCP_FIN_WAIT;
  assign in_closing          = state.state == TCP_CLOSING;
  assign in_time_wait        = state.state == TCP_TIME_WAIT;
  assign in_closed           = state.state == TCP_CLOSED;
  assign in_flow_new         = state.state == FLOW_NEW;
  assign in_flow_established = state.state == FLOW_ESTABLISHED;
  assign in_tcp              = in_syn_sent || in_syn_recv || in_open || in_closed;
  assign in_open             = in_established || in_fin_wait || in_closing || in_time_wait;

  // ==========================================================================
  // Sender and receiver sides
  // ==========================================================================

  vfw_dir_state_t sender;
  vfw_dir_state_t receiver;
  logic           sender_raw;
  logic           from_originator;
  logic           from_fin_side;
  logic           fin_sent;

  assign sender          = seg.upper ? state.upper : state.lower;
  assign receiver        = seg.upper ? state.lower : state.upper;
  assign sender_raw      = seg.upper ? state.upper_raw : state.lower_raw;
  assign from_originator = seg.upper == state.orig_upper;
  assign from_fin_side   = seg.upper == state.fin_upper;
  assign fin_sent        = in_closing || in_time_wait || (in_fin_wait && from_fin_side);

  // ==========================================================================
  // Scaled windows
  // ==========================================================================

  // Both endpoints' windows are shifted straight from the state and selected
  // afterwards, so the shifters do not wait for the direction select. A window
  // taken from a SYN or SYN+ACK is never scaled, and when scaling is not in
  // force both scales are held at zero.
  logic [SeqBits-1:0] lower_window;
  logic [SeqBits-1:0] upper_window;
  logic [SeqBits-1:0] lower_span;
  logic [SeqBits-1:0] upper_span;

  assign lower_window = SeqBits'(state.lower.window) << (state.lower_raw ? '0 : state.lower.scale);
  assign upper_window = SeqBits'(state.upper.window) << (state.upper_raw ? '0 : state.upper.scale);
  assign lower_span   = (|lower_window[SeqBits-1:TcpWinBits]) ? lower_window : MinWinSpan;
  assign upper_span   = (|upper_window[SeqBits-1:TcpWinBits]) ? upper_window : MinWinSpan;

  logic [SeqBits-1:0] receiver_window;
  logic [SeqBits-1:0] receiver_span;
  logic [SeqBits-1:0] sender_span;

  assign receiver_window = seg.upper ? lower_window : upper_window;
  assign receiver_span   = seg.upper ? lower_span : upper_span;
  assign sender_span     = seg.upper ? upper_span : lower_span;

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
  logic half_away;
  logic seq_beyond;
  logic window_ok;

  assign seq_in       = !top_margin[SeqBits-1] && !bottom_margin[SeqBits-1];
  assign seq_advanced = advance[SeqBits-1];
  assign ack_in       = !ack_over[SeqBits-1] && !ack_margin[SeqBits-1];
  assign ack_exact    = seg.ack == receiver.seq_edge;
  assign end_same     = seg.seq_end == sender.seq_edge;
  assign window_ok    = seq_in && seg.has_ack && ack_in;

  // The sign of the difference alone would also take a sequence exactly half
  // the space away as beyond, so that one equality is taken out.
  assign half_away    = seg.seq == (sender.seq_edge ^ HalfSpace);
  assign seq_beyond   = beyond[SeqBits-1] && !half_away;

  // ==========================================================================
  // Rows by shape
  // ==========================================================================

  // Each shape is a row of the transition table before its sequence and
  // acknowledgment tests. At most one holds for a segment, and it is known
  // from the class, the state and the direction alone.
  logic shape_create;
  logic shape_syn_again;
  logic shape_respond;
  logic shape_syn_ack_again;
  logic shape_confirm;
  logic shape_data;
  logic shape_reopen;
  logic shape_reset_early;
  logic shape_reset;

  assign shape_create        = in_none && seg.kind_bits.syn;
  assign shape_syn_again     = in_syn_sent && from_originator && seg.kind_bits.syn;
  assign shape_respond       = in_syn_sent && !from_originator && seg.kind_bits.syn_ack;
  assign shape_syn_ack_again = in_syn_recv && !from_originator && seg.kind_bits.syn_ack;
  assign shape_confirm       = in_syn_recv && from_originator && seg.kind_bits.ack;
  assign shape_data          = in_open && (seg.kind_bits.ack || seg.kind_bits.fin);
  assign shape_reopen        = (in_time_wait || in_closed) && from_originator && seg.kind_bits.syn;
  assign shape_reset_early   = in_syn_sent && !from_originator && seg.kind_bits.rst;
  assign shape_reset         = in_tcp && !shape_reset_early && seg.kind_bits.rst;

  // ==========================================================================
  // Verdict
  // ==========================================================================

  // Data past a side's own FIN is refused, because that side has no sequence
  // space left beyond its FIN.
  logic data_ok;
  logic reopen_ok;
  logic tcp_accept;
  logic flow_accept;

  assign data_ok = window_ok && !(fin_sent && seq_advanced);
  assign reopen_ok = shape_reopen && seq_beyond;

  assign tcp_accept = shape_create
      || (shape_syn_again && end_same)
      || (shape_respond && ack_exact)
      || (shape_syn_ack_again && ack_exact && end_same)
      || (shape_confirm && ack_exact && seq_in)
      || (shape_data && data_ok)
      || reopen_ok
      || (shape_reset_early && seg.has_ack && ack_exact)
      || (shape_reset && seq_in);

  assign flow_accept = in_none || in_flow_new || in_flow_established;

  assign accept = seg.tcp ? tcp_accept : flow_accept;
  assign reopen = seg.tcp && reopen_ok;

  // ==========================================================================
  // Updated sides
  // ==========================================================================

  // A data segment moves the edge forward only. Its window replaces the
  // sender's only when its end is at or beyond the edge, so an old
  // retransmission keeps the window and the raw mark of the newer segment.
  logic           window_taken;
  vfw_dir_state_t sender_data;
  logic           sender_data_raw;

  assign window_taken = seq_advanced || end_same;

  always_comb begin
    sender_data          = sender;
    sender_data.seq_edge = seq_advanced ? seg.seq_end : sender.seq_edge;
    sender_data.window   = window_taken ? seg.window : sender.window;
    sender_data_raw      = window_taken ? 1'b0 : sender_raw;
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
  // State code after an accepted segment
  // ==========================================================================

  vfw_tcp_state_e data_code;
  vfw_tcp_state_e tcp_code;
  vfw_tcp_state_e flow_code;

  always_comb begin
    data_code = state.state;
    if (in_established) begin
      data_code = seg.kind_bits.fin ? TCP_FIN_WAIT : TCP_ESTABLISHED;
    end else if (in_fin_wait && seg.kind_bits.fin && !from_fin_side) begin
      data_code = TCP_CLOSING;
    end else if (in_closing && from_fin_side && ack_exact) begin
      data_code = TCP_TIME_WAIT;
    end
  end

  always_comb begin
    tcp_code = state.state;
    if (seg.kind_bits.rst) begin
      tcp_code = TCP_CLOSED;
    end else if (shape_create || shape_reopen) begin
      tcp_code = TCP_SYN_SENT;
    end else if (shape_respond) begin
      tcp_code = TCP_SYN_RECV;
    end else if (shape_confirm) begin
      tcp_code = TCP_ESTABLISHED;
    end else if (shape_data) begin
      tcp_code = data_code;
    end
  end

  always_comb begin
    flow_code = FLOW_ESTABLISHED;
    if (in_none || (in_flow_new && from_originator)) begin
      flow_code = FLOW_NEW;
    end
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  state_t updated;

  always_comb begin
    updated = state;
    if (!seg.tcp) begin
      if (in_none) begin
        updated            = '0;
        updated.orig_upper = seg.upper;
      end
      updated.state = flow_code;
    end else begin
      updated.state = tcp_code;
      if (shape_create || shape_reopen) begin
        updated.orig_upper     = seg.upper;
        updated.wscale_offered = seg.wscale_valid;
        updated.fin_upper      = 1'b0;
        updated.lower_raw      = 1'b1;
        updated.upper_raw      = 1'b1;
        updated.lower          = seg.upper ? empty_side : sender_syn;
        updated.upper          = seg.upper ? sender_syn : empty_side;
      end else if (shape_respond) begin
        updated.lower = seg.upper ? originator_kept : responder_syn;
        updated.upper = seg.upper ? responder_syn : originator_kept;
        if (seg.upper) begin
          updated.upper_raw = 1'b1;
        end else begin
          updated.lower_raw = 1'b1;
        end
      end else if (shape_confirm || shape_data) begin
        if (seg.upper) begin
          updated.upper     = sender_data;
          updated.upper_raw = sender_data_raw;
        end else begin
          updated.lower     = sender_data;
          updated.lower_raw = sender_data_raw;
        end
        if (in_established && seg.kind_bits.fin) begin
          updated.fin_upper = seg.upper;
        end
      end
    end
  end

  assign next = accept ? updated : state;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The step holds no state. Its clock and reset only sample these checks and
  // hold them off until the first reset, since a random start state can show
  // a valid segment before then.
  logic [8:0] rows_held;

  assign rows_held = {
    shape_create,
    shape_syn_again,
    shape_respond,
    shape_syn_ack_again,
    shape_confirm,
    shape_data,
    shape_reopen,
    shape_reset_early,
    shape_reset
  };

  a_state_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> state.state inside {TCP_NONE, TCP_SYN_SENT, TCP_SYN_RECV, TCP_ESTABLISHED,
                                        TCP_FIN_WAIT, TCP_CLOSING, TCP_TIME_WAIT, TCP_CLOSED,
                                        FLOW_NEW, FLOW_ESTABLISHED})
  else $error("step: illegal state code %0d", $sampled(state.state));

  a_class_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> (seg.kind_bits == '0) == (seg.kind == SEG_OTHER))
  else $error("step: class bits disagree with the class");

  a_one_row :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> $countones(rows_held) <= 1)
  else $error("step: two rows hold for one segment");

  a_reject_kept :
  assert property (@(posedge clk) disable iff (!rst_n) seg_valid |-> accept || next == state)
  else $error("step: rejected segment changed the state");

  a_reopen_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> !reopen || (accept && next.state == TCP_SYN_SENT))
  else $error("step: reopen without a new connection");

  a_accept_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> !accept || next.state != TCP_NONE)
  else $error("step: accepted segment left no connection");

  a_tcp_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> !(accept && seg.tcp) || next.state inside {TCP_SYN_SENT, TCP_SYN_RECV,
                                                               TCP_ESTABLISHED, TCP_FIN_WAIT,
                                                               TCP_CLOSING, TCP_TIME_WAIT,
                                                               TCP_CLOSED})
  else $error("step: TCP segment left a non-TCP state");

  a_scale_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_valid |-> !accept || next.lower.scale <= MaxScale && next.upper.scale <= MaxScale)
  else $error("step: window scale above the limit");
`endif

endmodule
