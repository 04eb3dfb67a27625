// ============================================================================
// vfw_reset_sync.sv : asynchronous assert, synchronous release
// ============================================================================

module vfw_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n
);
endmodule
