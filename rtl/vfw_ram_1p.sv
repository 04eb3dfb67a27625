// ============================================================================
// vfw_ram_1p.sv : one-port RAM wrapper
// ============================================================================

module vfw_ram_1p
  import vfw_ram_pkg::*;
#(
    parameter  int unsigned WIDTH       = 256,
    parameter  int unsigned DEPTH       = 512,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AddrBits    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk,
    input  logic                enable,
    input  logic                write,
    input  logic [AddrBits-1:0] addr,
    input  logic [   WIDTH-1:0] wdata,
    output logic [   WIDTH-1:0] rdata
);

  // ==========================================================================
  // Placement
  // ==========================================================================

  localparam bit UseMacro = FORCE_MACRO || (WIDTH * DEPTH > FlopLimitBits);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Flop array
  if (!UseMacro) begin : g_flop

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          mem_q[addr] <= wdata;
        end else begin
          rdata_q <= mem_q[addr];
        end
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    // Tile shape

    localparam int unsigned Kind = best_macro(1'b0, WIDTH, DEPTH);
    localparam int unsigned TileDepth = macro_depth(1'b0, Kind);
    localparam int unsigned TileWidth = macro_width(1'b0, Kind);
    localparam int unsigned TileAddrBits = $clog2(TileDepth);
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * TileWidth;

    logic [TileAddrBits-1:0]               tile_addr;
    logic [     RowBits-1:0]               row;
    logic [     RowBits-1:0]               read_row_q;
    logic [    PadWidth-1:0]               wdata_padded;
    logic [  2**RowBits-1:0][PadWidth-1:0] row_rdata;
    // The last column's pad bits are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PadWidth-1:0]               rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (AddrBits > TileAddrBits) begin : g_rows
      assign tile_addr = addr[TileAddrBits-1:0];
      assign row       = RowBits'(addr[AddrBits-1:TileAddrBits]);
    end else begin : g_one_row
      assign tile_addr = TileAddrBits'(addr);
      assign row       = '0;
    end

    assign wdata_padded = PadWidth'(wdata);

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row

      logic row_enable;

      assign row_enable = enable && (row == RowBits'(unsigned'(r)));

      for (genvar c = 0; c < Columns; c++) begin : g_column

        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (Kind == 0) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 1) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 2) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 3) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 5) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 6) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == 7) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end

      end

    end

    // Rows past the last read as zero
    for (genvar r = Rows; r < 2 ** RowBits; r++) begin : g_pad_row
      assign row_rdata[r] = '0;
    end

    assign rdata_padded = row_rdata[read_row_q];
    assign rdata        = rdata_padded[WIDTH-1:0];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(enable))
  else $error("RAM enable is unknown");

  a_access_known :
  assert property (@(posedge clk) enable |-> !$isunknown({write, addr}))
  else $error("RAM write or address unknown while enabled");

  a_addr_range :
  assert property (@(posedge clk) enable |-> (32'(addr) < DEPTH))
  else $error("RAM address beyond depth");
`endif

endmodule
