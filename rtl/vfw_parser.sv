// ============================================================================
// vfw_parser.sv : header parser and descriptor builder
// ============================================================================

module vfw_parser
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG  = VfwCfgFull,
    parameter bit       PORT = 1'b0,
    parameter type      desc_t = vfw_desc_t
) (
    input  logic          clk,
    input  logic          rst_n,

    input  logic          rx_valid,
    input  logic          rx_sof,
    input  vfw_beat_t     rx_beat,
    input  vfw_handle_t   rx_handle,

    input  vfw_zone_map_t zone_map,

    output logic          desc_valid,
    output desc_t         desc
);
endmodule
