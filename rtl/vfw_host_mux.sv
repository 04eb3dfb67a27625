// ============================================================================
// vfw_host_mux.sv : joins both lanes' host copies at frame boundaries
// ============================================================================

module vfw_host_mux
  import vfw_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,

    input  logic [Ports-1:0]            in_valid,
    output logic [Ports-1:0]            in_ready,
    input  vfw_beat_t [Ports-1:0]       in_beat,
    input  vfw_host_user_t [Ports-1:0]  in_user,

    output logic                        host_tvalid,
    input  logic                        host_tready,
    output logic [BeatBits-1:0]         host_tdata,
    output logic [KeepBits-1:0]         host_tkeep,
    output logic                        host_tlast,
    output logic [HostUserBits-1:0]     host_tuser
);
endmodule
