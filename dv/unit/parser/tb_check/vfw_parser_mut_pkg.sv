// ============================================================================
// vfw_parser_mut_pkg.sv : reference model copy for testbench checks
// ============================================================================

package vfw_parser_mut_pkg;
  import vfw_pkg::*;

  typedef bit [7:0] vfw_bytes_t[$];

  `include "vfw_parser_model_mut.svh"

endpackage
