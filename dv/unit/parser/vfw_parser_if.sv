// ============================================================================
// vfw_parser_if.sv : parser testbench signals
// ============================================================================

interface vfw_parser_if
  import vfw_pkg::*;
(
  input logic clk
);

  logic          rst_n;
  logic          rx_valid;
  logic          rx_sof;
  vfw_beat_t     rx_beat;
  vfw_handle_t   rx_handle;
  vfw_zone_map_t zone_map;
  logic          desc_valid;
  vfw_desc_t     desc;

endinterface
