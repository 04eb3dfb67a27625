// ============================================================================
// vfw_tcp_prep.sv : segment-only terms ahead of the TCP step
// ============================================================================

module vfw_tcp_prep
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
#(
    parameter type seg_t  = vfw_tcp_seg_t,
    parameter type prep_t = vfw_tcp_prep_t,
    parameter type tag_t  = logic
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input seg_t in_seg,
    input tag_t in_tag,

    output logic  out_valid,
    output prep_t out_seg,
    output tag_t  out_tag
);

  // ==========================================================================
  // Stage 1: flag class and length
  // ==========================================================================

  logic           syn;
  logic           ack;
  logic           rst;
  logic           fin;
  vfw_tcp_class_e kind;

  assign syn = in_seg.flags[TcpSyn];
  assign ack = in_seg.flags[TcpAck];
  assign rst = in_seg.flags[TcpRst];
  assign fin = in_seg.flags[TcpFin];

  always_comb begin
    if (rst) begin
      kind = SEG_RST;
    end else if (syn && !fin) begin
      kind = ack ? SEG_SYN_ACK : SEG_SYN;
    end else if (fin && !syn) begin
      kind = SEG_FIN;
    end else if (ack && !syn) begin
      kind = SEG_ACK;
    end else begin
      kind = SEG_OTHER;
    end
  end

  vfw_tcp_kind_bits_t kind_bits;

  assign kind_bits = '{
          syn: kind == SEG_SYN,
          syn_ack: kind == SEG_SYN_ACK,
          ack: kind == SEG_ACK,
          fin: kind == SEG_FIN,
          rst: kind == SEG_RST
      };

  logic [  SeqBits-1:0] length;
  logic [ScaleBits-1:0] wscale;

  assign length = SeqBits'(in_seg.payload_len) + SeqBits'(syn) + SeqBits'(fin);
  assign wscale = (in_seg.wscale > MaxScale) ? MaxScale : in_seg.wscale;

  logic                valid_1_q;
  prep_t               seg_1_q;
  logic  [SeqBits-1:0] length_1_q;
  tag_t                tag_1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= in_valid;
    end
  end

  // Data registers load in each cycle, and the valid bits mark a segment
  always_ff @(posedge clk) begin
    seg_1_q.tcp          <= in_seg.tcp;
    seg_1_q.upper        <= in_seg.upper;
    seg_1_q.kind         <= kind;
    seg_1_q.kind_bits    <= kind_bits;
    seg_1_q.has_ack      <= ack;
    seg_1_q.seq          <= in_seg.seq;
    seg_1_q.seq_end      <= '0;
    seg_1_q.ack          <= in_seg.ack;
    seg_1_q.window       <= in_seg.window;
    seg_1_q.wscale_valid <= in_seg.wscale_valid;
    seg_1_q.wscale       <= in_seg.wscale_valid ? wscale : '0;
    length_1_q           <= length;
    tag_1_q              <= in_tag;
  end

  // ==========================================================================
  // Stage 2: sequence end
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    out_seg         <= seg_1_q;
    out_seg.seq_end <= seg_1_q.seq + length_1_q;
    out_tag         <= tag_1_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_seg.wscale <= MaxScale)
  else $error("prep: window scale above the limit");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_seg.kind inside {SEG_SYN, SEG_SYN_ACK, SEG_ACK, SEG_FIN, SEG_RST, SEG_OTHER})
  else $error("prep: illegal segment class");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_seg.kind == SEG_SYN |-> !out_seg.has_ack)
  else $error("prep: plain SYN with ACK");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $onehot0(
      out_seg.kind_bits
  ) && (out_seg.kind_bits == '0) == (out_seg.kind == SEG_OTHER))
  else $error("prep: class bits disagree with the class");
`endif

endmodule
