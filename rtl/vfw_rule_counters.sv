// ============================================================================
// vfw_rule_counters.sv : per-rule packet and byte counters
// ============================================================================

module vfw_rule_counters
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG       = VfwCfgDefault,
    parameter type      fate_t    = vfw_fate_t,
    parameter type      reg_req_t = vfw_reg_req_t,
    parameter type      reg_rsp_t = vfw_reg_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Released frames, one per port per cycle
    input logic  [Ports-1:0] fate_valid,
    input fate_t [Ports-1:0] fate,
    input logic  [Ports-1:0] fate_retired,

    // Counters of a slot taken by a new rule
    input  logic                clear_valid,
    output logic                clear_ready,
    input  logic [RuleBits-1:0] clear_slot,

    // Register window RegRuleCntBase to RegRuleCntLast
    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp
);

endmodule
