// ============================================================================
// vfw_counters.sv : per-port frame, byte and drop counters
// ============================================================================

module vfw_counters
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG = VfwCfgFull,
    parameter type      fate_t = vfw_fate_t,
    parameter type      eof_t  = vfw_eof_t
) (
    input  logic                    clk,
    input  logic                    rst_n,

    input  logic [Ports-1:0]        fate_valid,
    input  fate_t [Ports-1:0]       fate,
    input  logic [Ports-1:0]        window_full,
    input  logic [Ports-1:0]        eof_valid,
    input  eof_t [Ports-1:0]        eof,
    input  logic [Ports-1:0]        host_cut,

    input  logic                    rd_req,
    input  logic                    rd_port,
    input  logic [4:0]              rd_index,
    output logic                    rd_valid,
    output logic [63:0]             rd_data,

    output logic                    half_irq
);
endmodule
