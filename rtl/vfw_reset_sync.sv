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

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = sync_q[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $error("reset synchronizer needs at least two stages");
  end

  // Release only after the asynchronous reset has been high for the chain
  a_release_late :
  assert property (@(posedge clk) $rose(rst_n) |-> $past(rst_n_async, STAGES - 1));

  // Assertion follows the asynchronous reset at once
  a_assert_now :
  assert property (@(posedge clk) !rst_n_async |-> !rst_n);
`endif

endmodule
