// ============================================================================
// vfw_rx_gate.sv : RX frame framing and handle admission
// ============================================================================

module vfw_rx_gate
  import vfw_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,

    input  logic                  rx_tvalid,
    input  logic [BeatBits-1:0]   rx_tdata,
    input  logic [KeepBits-1:0]   rx_tkeep,
    input  logic                  rx_tlast,
    input  logic                  rx_tuser,

    output logic                  alloc_req,
    input  logic                  alloc_grant,

    output logic                  out_valid,
    output logic                  out_sof,
    output vfw_beat_t             out_beat,

    output logic                  window_full
);
endmodule
