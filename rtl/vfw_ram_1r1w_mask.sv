// ============================================================================
// vfw_ram_1r1w_mask.sv : one-read one-write RAM wrapper with bit mask
// ============================================================================

module vfw_ram_1r1w_mask
  import vfw_ram_pkg::*;
#(
    parameter  int unsigned WIDTH       = 64,
    parameter  int unsigned DEPTH       = 64,
    parameter  bit          FORCE_MACRO = 1'b0,
    localparam int unsigned AddrBits    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk,
    input  logic                read,
    input  logic [AddrBits-1:0] raddr,
    output logic [   WIDTH-1:0] rdata,
    input  logic                write,
    input  logic [AddrBits-1:0] waddr,
    input  logic [   WIDTH-1:0] wdata,
    input  logic [   WIDTH-1:0] wmask
);

  // ==========================================================================
  // Placement
  // ==========================================================================

  // Large arrays are tiled from the register-file macros only. Tiling fits
  // every shape, so the one-port macros are never needed here.
  localparam bit UseMacro = FORCE_MACRO || (WIDTH * DEPTH > FlopLimitBits);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A read of the word being written returns the old word here and an
  // unknown word on the macros, so callers must forward around it.
  if (!UseMacro) begin : g_flop

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (write) begin
        mem_q[waddr] <= (mem_q[waddr] & ~wmask) | (wdata & wmask);
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    // Tile shape

    localparam int unsigned Kind = best_macro(1'b1, WIDTH, DEPTH);
    localparam int unsigned TileDepth = macro_depth(1'b1, Kind);
    localparam int unsigned TileWidth = macro_width(1'b1, Kind);
    localparam int unsigned TileAddrBits = $clog2(TileDepth);
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Columns * TileWidth;

    logic [TileAddrBits-1:0]               tile_raddr;
    logic [TileAddrBits-1:0]               tile_waddr;
    logic [     RowBits-1:0]               read_row;
    logic [     RowBits-1:0]               write_row;
    logic [     RowBits-1:0]               read_row_q;
    logic [    PadWidth-1:0]               wdata_padded;
    logic [    PadWidth-1:0]               wmask_padded;
    logic [  2**RowBits-1:0][PadWidth-1:0] row_rdata;
    // The last column's pad bits are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PadWidth-1:0]               rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    // Address split
    if (AddrBits > TileAddrBits) begin : g_rows
      assign tile_raddr = raddr[TileAddrBits-1:0];
      assign tile_waddr = waddr[TileAddrBits-1:0];
      assign read_row   = RowBits'(raddr[AddrBits-1:TileAddrBits]);
      assign write_row  = RowBits'(waddr[AddrBits-1:TileAddrBits]);
    end else begin : g_one_row
      assign tile_raddr = TileAddrBits'(raddr);
      assign tile_waddr = TileAddrBits'(waddr);
      assign read_row   = '0;
      assign write_row  = '0;
    end

    assign wdata_padded = PadWidth'(wdata);
    assign wmask_padded = PadWidth'(wmask);

    always_ff @(posedge clk) begin
      if (read) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row

      logic row_read;
      logic row_write;

      assign row_read  = read && (read_row == RowBits'(unsigned'(r)));
      assign row_write = write && (write_row == RowBits'(unsigned'(r)));

      for (genvar c = 0; c < Columns; c++) begin : g_column

        logic [TileWidth-1:0] tile_wdata;
        logic [TileWidth-1:0] tile_wmask;
        logic [TileWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[c*TileWidth+:TileWidth];
        assign tile_wmask = wmask_padded[c*TileWidth+:TileWidth];
        assign row_rdata[r][c*TileWidth+:TileWidth] = tile_rdata;

        if (Kind == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask)
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (tile_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata),
              .wmask_in (tile_wmask)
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

`ifdef FORMAL

  // Proofs take only clocked one-expression checks, and see no unknowns
  always @(posedge clk) begin
    assert (!read || (32'(raddr) < DEPTH));
    assert (!write || (32'(waddr) < DEPTH));
  end

`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  a_enable_known :
  assert property (@(posedge clk) !$isunknown({read, write}))
  else $error("RAM read or write enable is unknown");

  a_raddr_known :
  assert property (@(posedge clk) read |-> !$isunknown(raddr))
  else $error("RAM read address unknown while reading");

  a_waddr_known :
  assert property (@(posedge clk) write |-> !$isunknown(waddr))
  else $error("RAM write address unknown while writing");

  a_raddr_range :
  assert property (@(posedge clk) read |-> (32'(raddr) < DEPTH))
  else $error("RAM read address beyond depth");

  a_waddr_range :
  assert property (@(posedge clk) write |-> (32'(waddr) < DEPTH))
  else $error("RAM write address beyond depth");
`endif
`endif

endmodule
