// ============================================================================
// vfw_ram_1p.sv : one-port RAM wrapper
// ============================================================================

module vfw_ram_1p #(
    parameter int unsigned WIDTH = 256,
    parameter int unsigned DEPTH = 512,
    parameter bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk,
    input  logic                enable,
    input  logic                write,
    input  logic [AddrBits-1:0] addr,
    input  logic [WIDTH-1:0]    wdata,
    output logic [WIDTH-1:0]    rdata
);
endmodule
