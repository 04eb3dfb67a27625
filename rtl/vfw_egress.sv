// ============================================================================
// vfw_egress.sv : reorder window, TX lane and host copy for one port
// ============================================================================

module vfw_egress
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgFull,
    parameter bit       PORT = 1'b0,
    parameter type      decision_t  = vfw_decision_t,
    parameter type      eof_t       = vfw_eof_t,
    parameter type      cmd_t       = vfw_lane_cmd_t,
    parameter type      lane_beat_t = vfw_lane_beat_t,
    parameter type      fate_t      = vfw_fate_t
) (
    input  logic                  clk,
    input  logic                  rst_n,

    input  logic                  alloc_req,
    output logic                  alloc_grant,
    output logic [WindowBits-1:0] alloc_index,

    input  logic                  decision_valid,
    input  decision_t             decision,

    input  logic                  eof_valid,
    input  eof_t                  eof,

    output logic                  lane_cmd_valid,
    input  logic                  lane_cmd_ready,
    output cmd_t                  lane_cmd,
    input  logic                  lane_valid,
    output logic                  lane_ready,
    input  lane_beat_t            lane_beat,
    input  logic                  lane_done_valid,
    input  logic [WindowBits-1:0] lane_done_index,

    output logic                  tx_valid,
    input  logic                  tx_ready,
    output vfw_beat_t             tx_beat,

    output logic                  host_valid,
    input  logic                  host_ready,
    output vfw_beat_t             host_beat,
    output vfw_host_user_t        host_user,

    output logic                  fate_valid,
    output fate_t                 fate,
    output logic                  host_cut
);
endmodule
