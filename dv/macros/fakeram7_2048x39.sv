// ============================================================================
// fakeram7_2048x39.sv : behavioral model of the one-port macro
// ============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int Depth = 2048;

  logic [38:0] mem[Depth];

  // An unknown enable, write or write address spoils the whole array
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in)) begin
      for (int i = 0; i < Depth; i++) mem[i] <= 'x;
      rd_out <= 'x;
    end else if (ce_in) begin
      if ($isunknown(we_in)) begin
        for (int i = 0; i < Depth; i++) mem[i] <= 'x;
        rd_out <= 'x;
      end else if (we_in) begin
        if ($isunknown(addr_in)) begin
          for (int i = 0; i < Depth; i++) mem[i] <= 'x;
        end else begin
          mem[addr_in] <= wd_in;
        end
        rd_out <= 'x;
      end else begin
        rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
      end
    end
  end

endmodule
