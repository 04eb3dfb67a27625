// ============================================================================
// vfw_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module vfw_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64,
    parameter bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AddrBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk,
    input  logic                read,
    input  logic [AddrBits-1:0] raddr,
    output logic [WIDTH-1:0]    rdata,
    input  logic                write,
    input  logic [AddrBits-1:0] waddr,
    input  logic [WIDTH-1:0]    wdata
);
endmodule
