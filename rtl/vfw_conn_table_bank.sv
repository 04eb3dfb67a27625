// ============================================================================
// vfw_conn_table_bank.sv : one connection table bank of four ways
// ============================================================================

module vfw_conn_table_bank
  import vfw_pkg::*;
#(
    parameter  int unsigned ROWS    = 512,
    localparam int unsigned RowBits = (ROWS > 1) ? $clog2(ROWS) : 1
) (
    input logic clk,

    input  logic [   Ways-1:0]               enable,
    input  logic                             write,
    input  logic [RowBits-1:0]               row,
    input  logic [   Ways-1:0][SlotBits-1:0] wdata,
    output logic [   Ways-1:0][SlotBits-1:0] rdata
);

  // ==========================================================================
  // Way RAMs
  // ==========================================================================

  for (genvar w = 0; w < Ways; w++) begin : g_way
    vfw_ram_1p #(
        .WIDTH(SlotBits),
        .DEPTH(ROWS)
    ) u_ram (
        .clk   (clk),
        .enable(enable[w]),
        .write (write),
        .addr  (row),
        .wdata (wdata[w]),
        .rdata (rdata[w])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_write_has_way :
  assert property (@(posedge clk) write |-> (enable != '0))
  else $error("bank write with no way enabled");

  a_read_all_ways :
  assert property (@(posedge clk) (enable != '0) && !write |-> (enable == '1))
  else $error("bank read of only some ways");
`endif

endmodule
