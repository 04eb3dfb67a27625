// ============================================================================
// vfw_parser_tb_pkg.sv : parser testbench classes
// ============================================================================

package vfw_parser_tb_pkg;
  import vfw_pkg::*;

  typedef bit [7:0] vfw_bytes_t[$];

  `include "vfw_parser_model.svh"
  `include "vfw_parser_frame.svh"
  `include "vfw_parser_gen.svh"
  `include "vfw_parser_env.svh"
  `include "vfw_parser_directed.svh"

endpackage
