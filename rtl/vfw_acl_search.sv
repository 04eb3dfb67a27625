// ============================================================================
// vfw_acl_search.sv : port boundary search and per-tag row store
// ============================================================================

module vfw_acl_search
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG          = VfwCfgFull,
    parameter  type         search_t     = vfw_acl_search_t,
    localparam int unsigned Levels       = AclSearchLevels,
    localparam int unsigned PointerDepth = CFG.intervals,
    localparam int unsigned PointerBits  = $clog2(PointerDepth),
    localparam int unsigned StoreDepth   = 2 ** AclStoreTagBits,
    localparam int unsigned StoreWidth   = 2 * AclRowBits + 1
) (
    input logic clk,
    input logic rst_n,

    input logic    search_valid,
    input search_t search,

    input  logic                                       lookup_read,
    input  logic [AclStoreTagBits-1:0]                 lookup_tag,
    output logic [                1:0][AclRowBits-1:0] lookup_row,
    output logic                                       lookup_generation,

    input logic                       boundary_write,
    input logic                       pointer_write,
    input logic                       table_field,
    input logic                       table_generation,
    input logic [AclIntervalBits-1:0] table_index,
    input logic [     L4PortBits-1:0] table_boundary,
    input logic [     AclRowBits-1:0] table_row
);

  typedef struct packed {
    logic [1:0][L4PortBits-1:0]      port;
    logic                            generation;
    logic [AclStoreTagBits-1:0]      tag;
    logic [1:0][AclIntervalBits-1:0] interval;
  } stage_t;

  // Stage n holds a search after n levels were compared. Each level from 1
  // on is kept as two halves, the entries whose last prefix bit is 0 and 1.
  // Both are read from the registered prefix while the level above compares,
  // and that compare picks the half, so no compare drives a RAM address.
  logic   [           Levels:0] stage_valid;
  stage_t [           Levels:0] stage_q;
  stage_t [           Levels:0] stage_next;
  logic   [           Levels:0] valid_next;

  // ==========================================================================
  // Boundary write placement
  // ==========================================================================

  // Sorted entry j sits at level 7 - tz(j + 1), position (j + 1) >> (tz + 1),
  // the entry that level probes for that interval prefix.
  logic   [  AclIntervalBits:0] entry_number;
  logic   [                2:0] entry_zeros;
  logic   [AclIntervalBits-1:0] entry_position;

  assign entry_number = {1'b0, table_index} + 9'd1;

  always_comb begin
    entry_zeros = 3'd7;
    for (int z = 7; z >= 0; z--) begin
      if (entry_number[z]) begin
        entry_zeros = 3'(z);
      end
    end
  end

  assign entry_position = AclIntervalBits'(entry_number >> ({1'b0, entry_zeros} + 4'd1));

  // ==========================================================================
  // Levels
  // ==========================================================================

  always_comb begin
    stage_next[0]            = '0;
    stage_next[0].port[0]    = search.src_port;
    stage_next[0].port[1]    = search.dst_port;
    stage_next[0].generation = search.generation;
    stage_next[0].tag        = search.tag[AclStoreTagBits-1:0];
    valid_next[0]            = search_valid;
  end

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Width = (level == 0) ? 1 : level;
    localparam int unsigned Halves = (level == 0) ? 1 : 2;
    localparam int unsigned Shift = Levels - 1 - level;

    logic [1:0] taken;

    for (genvar f = 0; f < 2; f++) begin : g_field
      logic [    Halves-1:0][L4PortBits-1:0] rdata;
      logic [     Width-1:0]                 raddr;
      logic [     Width-1:0]                 waddr;
      logic                                  read;
      logic                                  write;
      logic [L4PortBits-1:0]                 boundary;

      // Level 0 is read from the request, level n from stage n - 1
      if (level == 0) begin : g_root
        assign raddr = stage_next[0].generation;
        assign read  = valid_next[0];
        assign waddr = table_generation;
      end else begin : g_inner
        assign raddr = Width'((32'(stage_q[level-1].generation) << (level - 1))
                            | 32'(stage_q[level-1].interval[f] >> (Shift + 2)));
        assign read = stage_valid[level-1];
        assign waddr = Width'((32'(table_generation) << (level - 1)) | 32'(entry_position >> 1));
      end

      assign write = boundary_write && (table_field == f[0]) && (32'(entry_zeros) == Shift);

      for (genvar h = 0; h < Halves; h++) begin : g_half
        vfw_ram_1r1w #(
            .WIDTH(L4PortBits),
            .DEPTH(2 ** Width)
        ) u_level (
            .clk  (clk),
            .read (read),
            .raddr(raddr),
            .rdata(rdata[h]),
            .write(write && (Halves == 1 || entry_position[0] == h[0])),
            .waddr(waddr),
            .wdata(table_boundary)
        );
      end

      if (level == 0) begin : g_pick_root
        assign boundary = rdata[0];
      end else begin : g_pick_half
        assign boundary = rdata[stage_q[level].interval[f][Shift+1]];
      end

      assign taken[f] = boundary <= stage_q[level].port[f];
    end

    always_comb begin
      stage_next[level+1] = stage_q[level];
      valid_next[level+1] = stage_valid[level];
      for (int f = 0; f < 2; f++) begin
        stage_next[level+1].interval[f][Shift] = taken[f];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= valid_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n <= Levels; n++) begin
      if (valid_next[n]) begin
        stage_q[n] <= stage_next[n];
      end
    end
  end

  // ==========================================================================
  // Row pointers
  // ==========================================================================

  // Pointer pairs are read from stage 7 while level 7 compares
  logic [1:0][AclRowBits-1:0] pointer_rdata;

  for (genvar f = 0; f < 2; f++) begin : g_pointer
    logic [1:0][AclRowBits-1:0] rdata;
    logic [   PointerBits-1:0] raddr;
    logic [   PointerBits-1:0] waddr;

    assign raddr = {
      stage_q[Levels-1].generation, stage_q[Levels-1].interval[f][AclIntervalBits-1:1]
    };
    assign waddr = {table_generation, table_index[AclIntervalBits-1:1]};

    for (genvar h = 0; h < 2; h++) begin : g_half
      vfw_ram_1r1w #(
          .WIDTH(AclRowBits),
          .DEPTH(PointerDepth)
      ) u_pointer (
          .clk  (clk),
          .read (stage_valid[Levels-1]),
          .raddr(raddr),
          .rdata(rdata[h]),
          .write(pointer_write && (table_field == f[0]) && (table_index[0] == h[0])),
          .waddr(waddr),
          .wdata(table_row)
      );
    end

    assign pointer_rdata[f] = rdata[stage_q[Levels].interval[f][0]];
  end

  // ==========================================================================
  // Row store, one entry per tag
  // ==========================================================================

  logic [StoreWidth-1:0] store_rdata;

  vfw_ram_1r1w #(
      .WIDTH(StoreWidth),
      .DEPTH(StoreDepth)
  ) u_store (
      .clk  (clk),
      .read (lookup_read),
      .raddr(lookup_tag),
      .rdata(store_rdata),
      .write(stage_valid[Levels]),
      .waddr(stage_q[Levels].tag),
      .wdata({stage_q[Levels].generation, pointer_rdata[1], pointer_rdata[0]})
  );

  assign lookup_row[0]     = store_rdata[AclRowBits-1:0];
  assign lookup_row[1]     = store_rdata[2*AclRowBits-1:AclRowBits];
  assign lookup_generation = store_rdata[StoreWidth-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_write |-> table_index < AclIntervalBits'(CFG.intervals - 1));

  a_one_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(boundary_write && pointer_write));

  a_store_writes_searches :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid |-> ##(AclSearchDistance - 1) stage_valid[Levels]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
