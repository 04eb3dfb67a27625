// ============================================================================
// vfw_pkt_buf.sv : paged packet buffer with two writers and two lanes
// ============================================================================

module vfw_pkt_buf
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgFull,
    parameter type      eof_t = vfw_eof_t,
    parameter type      cmd_t = vfw_lane_cmd_t,
    parameter type      lane_beat_t = vfw_lane_beat_t,
    localparam int unsigned CountBits = $clog2(CFG.pages) + 1
) (
    input  logic                                clk,
    input  logic                                rst_n,

    input  logic [Ports-1:0]                    wr_valid,
    input  logic [Ports-1:0]                    wr_sof,
    input  vfw_beat_t [Ports-1:0]               wr_beat,
    input  vfw_handle_t [Ports-1:0]             wr_handle,

    output logic [Ports-1:0]                    eof_valid,
    output eof_t [Ports-1:0]                    eof,

    input  logic [Ports-1:0]                    lane_cmd_valid,
    output logic [Ports-1:0]                    lane_cmd_ready,
    input  cmd_t [Ports-1:0]                    lane_cmd,
    output logic [Ports-1:0]                    lane_valid,
    input  logic [Ports-1:0]                    lane_ready,
    output lane_beat_t [Ports-1:0]              lane_beat,
    output logic [Ports-1:0]                    lane_done_valid,
    output logic [Ports-1:0][WindowBits-1:0]    lane_done_index,

    input  logic [Ports-1:0][CountBits-1:0]     reserve_pages,
    output logic [CountBits-1:0]                free_pages,
    output logic [Ports-1:0][CountBits-1:0]     used_pages
);
endmodule
