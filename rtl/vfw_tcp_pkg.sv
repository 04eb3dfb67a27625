// ============================================================================
// vfw_tcp_pkg.sv : TCP tracker segment and connection state types
// ============================================================================

/* verilator lint_off UNUSEDPARAM */
package vfw_tcp_pkg;

  import vfw_pkg::*;

  // ==========================================================================
  // Widths and limits
  // ==========================================================================

  localparam int unsigned SeqBits = 32;
  localparam int unsigned TcpWinBits = 16;
  localparam int unsigned ScaleBits = 4;
  localparam int unsigned PrepStages = 2;

  localparam logic [ScaleBits-1:0] MaxScale = 4'd14;
  localparam logic [SeqBits-1:0] MinWinSpan = 32'd65535;
  localparam logic [SeqBits-1:0] HalfSpace = 32'h8000_0000;

  // ==========================================================================
  // Connection states
  // ==========================================================================

  // Codes 8 and 9 are the UDP and ICMP pseudo-states.
  typedef enum logic [TcpStateBits-1:0] {
    TCP_NONE         = 4'd0,
    TCP_SYN_SENT     = 4'd1,
    TCP_SYN_RECV     = 4'd2,
    TCP_ESTABLISHED  = 4'd3,
    TCP_FIN_WAIT     = 4'd4,
    TCP_CLOSING      = 4'd5,
    TCP_TIME_WAIT    = 4'd6,
    TCP_CLOSED       = 4'd7,
    FLOW_NEW         = 4'd8,
    FLOW_ESTABLISHED = 4'd9
  } vfw_tcp_state_e;

  // Fields of one connection. It maps onto the connection slot as state,
  // orig_upper, lower_dir, upper_dir, and the four flags in spare.
  typedef struct packed {
    vfw_tcp_state_e state;
    logic           orig_upper;
    logic           wscale_offered;  // originator SYN carried the option
    logic           fin_upper;       // side of the first FIN
    logic           lower_raw;       // window taken from a SYN, unscaled
    logic           upper_raw;
    vfw_dir_state_t lower;
    vfw_dir_state_t upper;
  } vfw_tcp_state_t;

  // ==========================================================================
  // Segments
  // ==========================================================================

  typedef enum logic [2:0] {
    SEG_SYN     = 3'd0,
    SEG_SYN_ACK = 3'd1,
    SEG_ACK     = 3'd2,
    SEG_FIN     = 3'd3,
    SEG_RST     = 3'd4,
    SEG_OTHER   = 3'd5
  } vfw_tcp_class_e;

  // Segment class, one bit each, decoded ahead of the step
  typedef struct packed {
    logic syn;
    logic syn_ack;
    logic ack;
    logic fin;
    logic rst;
  } vfw_tcp_kind_bits_t;

  // Segment fields taken from the descriptor
  typedef struct packed {
    logic                    tcp;
    logic                    upper;         // sender is the upper endpoint
    logic [7:0]              flags;
    logic [SeqBits-1:0]      seq;
    logic [SeqBits-1:0]      ack;
    logic [TcpWinBits-1:0]   window;
    logic                    wscale_valid;
    logic [ScaleBits-1:0]    wscale;
    logic [FrameLenBits-1:0] payload_len;
  } vfw_tcp_seg_t;

  // Prepared segment, the step input
  typedef struct packed {
    logic                  tcp;
    logic                  upper;
    vfw_tcp_class_e        kind;
    vfw_tcp_kind_bits_t    kind_bits;
    logic                  has_ack;
    logic [SeqBits-1:0]    seq;
    logic [SeqBits-1:0]    seq_end;
    logic [SeqBits-1:0]    ack;
    logic [TcpWinBits-1:0] window;
    logic                  wscale_valid;
    logic [ScaleBits-1:0]  wscale;
  } vfw_tcp_prep_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
