// ============================================================================
// vfw_flow_ctrl.sv : descriptor intake, dispatch and decisions
// ============================================================================

module vfw_flow_ctrl
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgFull,
    parameter type      desc_t     = vfw_desc_t,
    parameter type      decision_t = vfw_decision_t
) (
    input  logic                       clk,
    input  logic                       rst_n,

    input  logic [Ports-1:0]           desc_valid,
    input  desc_t [Ports-1:0]          desc,

    input  vfw_zone_cfg_t [Zones-1:0]  zone_cfg,
    input  logic                       fail_open,
    input  logic                       table_ready,
    input  logic                       generation,

    output logic [Ports-1:0]           decision_valid,
    output decision_t [Ports-1:0]      decision
);
endmodule
