// ============================================================================
// vfw_policy_loader.sv : rule staging, ACL programming and commit
// ============================================================================

module vfw_policy_loader
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter vfw_cfg_t CFG       = VfwCfgDefault,
    parameter type      reg_req_t = vfw_reg_req_t,
    parameter type      reg_rsp_t = vfw_reg_rsp_t,
    parameter type      cmd_t     = vfw_acl_cmd_t
) (
    input logic clk,
    input logic rst_n,

    // Register window RegLoaderBase to RegLoaderLast
    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    // ACL programming
    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    input  logic cmd_done,

    // Generation in force, and lookups still in flight per generation
    output logic       generation,
    input  logic [1:0] generation_busy,

    // Commit walk by the sweeper, after the old generation has drained
    output logic walk_start,
    output logic walk_revalidate,
    input  logic walk_done,

    // Rule counters of a slot taken by a new rule
    output logic                clear_valid,
    input  logic                clear_ready,
    output logic [RuleBits-1:0] clear_slot
);

endmodule
