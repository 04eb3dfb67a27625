// ============================================================================
// vfw_acl_search.sv : port boundary search and per-tag row store
// ============================================================================

module vfw_acl_search
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG        = VfwCfgDefault,
    parameter  type         search_t   = vfw_acl_search_t,
    localparam int unsigned Levels     = AclSearchLevels,
    localparam int unsigned DeepWidth  = 64,
    localparam int unsigned DeepLevel  = 6,
    localparam int unsigned MacroLevel = 3,
    localparam int unsigned DeepDepth  = 32,
    localparam int unsigned DeepBits   = $clog2(DeepDepth),
    localparam int unsigned StoreDepth = 2 ** AclStoreTagBits,
    localparam int unsigned StoreWidth = 2 * AclRowBits + 1
) (
    input logic clk,
    input logic rst_n,

    input logic    search_valid,
    input search_t search,

    input  logic                                     lookup_read,
    input  logic [AclStoreTagBits:0]                 lookup_tag,
    output logic [              1:0][AclRowBits-1:0] lookup_row,
    output logic                                     lookup_generation,
    output logic [              1:0]                 search_busy,

    input  logic                       boundary_write,
    input  logic                       pointer_write,
    output logic                       table_done,
    input  logic                       table_field,
    input  logic                       table_generation,
    input  logic [AclIntervalBits-1:0] table_index,
    input  logic [     L4PortBits-1:0] table_boundary,
    input  logic [     AclRowBits-1:0] table_row
);

  typedef struct packed {
    logic [1:0][L4PortBits-1:0]      port;
    logic                            generation;
    logic [AclStoreTagBits:0]        tag;
    logic [1:0][AclIntervalBits-1:0] interval;
  } stage_t;

  // Stage n holds a search after n levels were compared. Levels 1 to 6 are
  // kept as two halves, the entries whose last prefix bit is 0 and 1. Both
  // are read from the registered prefix while the level above compares, and
  // that compare picks the half, so no compare drives a RAM address.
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

  logic deep_boundary;

  assign deep_boundary = boundary_write && (32'(entry_zeros) <= Levels - 1 - DeepLevel);

  // Writes to levels 0 to 6 land one cycle after the command, from these
  // registers, to keep the placement logic off the table write decode.
  logic                       level_write_q;
  logic                       level_field_q;
  logic                       level_generation_q;
  logic [                2:0] level_zeros_q;
  logic [AclIntervalBits-1:0] level_position_q;
  logic [     L4PortBits-1:0] level_boundary_q;

  // Levels from MacroLevel on are macros, which return an unknown word when
  // a read meets a write of the same entry. Their writes land one cycle
  // later still, and a read of that entry in that cycle takes the new value
  // from the write registers, so every search sees what the flop levels
  // would give it.
  logic                       level_late_q;
  logic [     L4PortBits-1:0] level_late_boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_write_q <= 1'b0;
      level_late_q  <= 1'b0;
    end else begin
      level_write_q <= boundary_write && !deep_boundary;
      level_late_q  <= level_write_q;
    end
  end

  always_ff @(posedge clk) begin
    level_late_boundary_q <= level_boundary_q;
  end

  always_ff @(posedge clk) begin
    if (boundary_write) begin
      level_field_q      <= table_field;
      level_generation_q <= table_generation;
      level_zeros_q      <= entry_zeros;
      level_position_q   <= entry_position;
      level_boundary_q   <= table_boundary;
    end
  end

  // ==========================================================================
  // Deep table writes
  // ==========================================================================

  // Levels 6 and 7 and the row pointers are packed four, four and eight to a
  // 64-bit word, one RAM per field and generation, to fit one-read one-write
  // macros with no write mask. An entry write reads its word and writes it
  // back on the next cycle, and starts only where no search of that
  // generation reads the RAM in either cycle, so searches never wait and a
  // RAM is never read in the cycle it is written. The generation being
  // rebuilt is not searched, and its writes go through at once.
  logic                     deep_request;
  logic                     deep_busy;
  logic                     deep_read;
  logic                     deep_write;
  logic                     deep_read_q;
  logic [         1:0][1:0] deep_read_field;
  logic [         1:0][1:0] deep_write_field;
  logic [DeepBits-1:0]      deep_addr;

  assign deep_request = deep_boundary || pointer_write;

  // A search of the generation reads level n now or in the next cycle. The
  // row pointers count as level 8.
  logic [Levels:DeepLevel] level_searched;

  for (genvar level = DeepLevel; level <= Levels; level++) begin : g_level_searched
    assign level_searched[level] =
        (stage_valid[level-1] && (stage_q[level-1].generation == table_generation))
        || (stage_valid[level-2] && (stage_q[level-2].generation == table_generation));
  end

  // Level n is busy while stage n - 1 or n - 2 holds a search of that
  // generation. The second stage reads the level in the cycle of the write
  // back, which the macro would answer with an unknown word.
  always_comb begin
    deep_busy = level_searched[Levels];
    if (!pointer_write) begin
      deep_busy = 1'b0;
      for (int level = DeepLevel; level < Levels; level++) begin
        if (32'(entry_zeros) == Levels - 1 - level) begin
          deep_busy = level_searched[level];
        end
      end
    end
  end

  assign deep_read = deep_request && !deep_read_q && !deep_busy;
  assign deep_write = deep_request && deep_read_q;
  assign table_done = (boundary_write && !deep_boundary) || deep_write;

  // Level n word is position[n-1:2], so level 6 uses the low four bits
  assign deep_addr = pointer_write ? table_index[AclIntervalBits-1:3]
                                   : entry_position[DeepBits+1:2];

  for (genvar f = 0; f < 2; f++) begin : g_deep_select
    for (genvar g = 0; g < 2; g++) begin : g_generation
      assign deep_read_field[f][g]  = deep_read && (table_field == f[0])
                                    && (table_generation == g[0]);
      assign deep_write_field[f][g] = deep_write && (table_field == f[0])
                                    && (table_generation == g[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deep_read_q <= 1'b0;
    end else begin
      deep_read_q <= deep_read;
    end
  end

  // ==========================================================================
  // Levels
  // ==========================================================================

  always_comb begin
    stage_next[0]            = '0;
    stage_next[0].port[0]    = search.src_port;
    stage_next[0].port[1]    = search.dst_port;
    stage_next[0].generation = search.generation;
    stage_next[0].tag        = search.tag[AclStoreTagBits:0];
    valid_next[0]            = search_valid;
  end

  // Deep and pointer RAMs read in the cycle they are written
  logic [Levels-1:DeepLevel][1:0][1:0] deep_meet;
  logic [               1:0][1:0]      pointer_meet;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Width = (level == 0) ? 1 : level;
    localparam int unsigned Shift = Levels - 1 - level;

    logic [1:0] taken;

    for (genvar f = 0; f < 2; f++) begin : g_field
      logic [L4PortBits-1:0] boundary;

      if (level == 0) begin : g_root
        logic [L4PortBits-1:0] rdata;

        vfw_ram_1r1w #(
            .WIDTH(L4PortBits),
            .DEPTH(2)
        ) u_level (
            .clk  (clk),
            .read (valid_next[0]),
            .raddr(stage_next[0].generation),
            .rdata(rdata),
            .write(level_write_q && (level_field_q == f[0]) && (32'(level_zeros_q) == Shift)),
            .waddr(level_generation_q),
            .wdata(level_boundary_q)
        );

        assign boundary = rdata;

      end else if (level < MacroLevel) begin : g_inner
        logic [      1:0][L4PortBits-1:0] rdata;
        logic [Width-1:0]                 raddr;
        logic [Width-1:0]                 waddr;
        logic                             write;

        // Level n is read from stage n - 1, whose prefix has n - 1 bits
        assign raddr = Width'((32'(stage_q[level-1].generation) << (level - 1))
                            | 32'(stage_q[level-1].interval[f] >> (Shift + 2)));
        assign waddr = Width'((32'(level_generation_q) << (level - 1))
                            | 32'(level_position_q >> 1));
        assign write = level_write_q && (level_field_q == f[0]) && (32'(level_zeros_q) == Shift);

        for (genvar h = 0; h < 2; h++) begin : g_half
          vfw_ram_1r1w #(
              .WIDTH(L4PortBits),
              .DEPTH(2 ** Width)
          ) u_level (
              .clk  (clk),
              .read (stage_valid[level-1]),
              .raddr(raddr),
              .rdata(rdata[h]),
              .write(write && (level_position_q[0] == h[0])),
              .waddr(waddr),
              .wdata(level_boundary_q)
          );
        end

        assign boundary = rdata[stage_q[level].interval[f][Shift+1]];

      end else if (level < DeepLevel) begin : g_inner_macro
        logic [      1:0][L4PortBits-1:0] rdata;
        logic [      1:0][L4PortBits-1:0] ram_rdata;
        logic [      1:0]                 forward_q;
        logic [Width-1:0]                 raddr;
        logic [Width-1:0]                 waddr;
        logic                             write;

        assign raddr = Width'((32'(stage_q[level-1].generation) << (level - 1))
                            | 32'(stage_q[level-1].interval[f] >> (Shift + 2)));
        assign waddr = Width'((32'(level_generation_q) << (level - 1))
                            | 32'(level_position_q >> 1));
        assign write = level_late_q && (level_field_q == f[0]) && (32'(level_zeros_q) == Shift);

        for (genvar h = 0; h < 2; h++) begin : g_half
          logic half_write;

          assign half_write = write && (level_position_q[0] == h[0]);

          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              forward_q[h] <= 1'b0;
            end else begin
              forward_q[h] <= half_write && stage_valid[level-1] && (raddr == waddr);
            end
          end

          vfw_ram_1r1w #(
              .WIDTH      (L4PortBits),
              .DEPTH      (2 ** Width),
              .FORCE_MACRO(1'b1)
          ) u_level (
              .clk  (clk),
              .read (stage_valid[level-1]),
              .raddr(raddr),
              .rdata(ram_rdata[h]),
              .write(half_write),
              .waddr(waddr),
              .wdata(level_boundary_q)
          );

          assign rdata[h] = forward_q[h] ? level_late_boundary_q : ram_rdata[h];
        end

        assign boundary = rdata[stage_q[level].interval[f][Shift+1]];

      end else begin : g_deep
        localparam int unsigned Depth = 2 ** (level - 2);
        localparam int unsigned Bits = level - 2;

        logic [1:0][DeepWidth-1:0] rdata;
        logic [1:0]                entry;
        logic                      generation;
        logic                      mine;

        // Level n word interval[7:10-n] holds the entries for the next two
        // bits, the last of them picked once level n - 1 has compared.
        assign entry      = stage_q[level].interval[f][Shift+2-:2];
        assign generation = stage_q[level].generation;
        assign mine       = !pointer_write && (32'(entry_zeros) == Shift);

        for (genvar g = 0; g < 2; g++) begin : g_generation
          logic [DeepWidth-1:0] wdata;
          logic [     Bits-1:0] raddr;
          logic                 table_read;
          logic                 search_read;

          assign table_read = deep_read_field[f][g] && mine;
          assign search_read = stage_valid[level-1] && (stage_q[level-1].generation == g[0]);
          assign raddr = table_read ? Bits'(deep_addr)
                                    : stage_q[level-1].interval[f][AclIntervalBits-1-:Bits];

          always_comb begin
            wdata = rdata[g];
            wdata[entry_position[1:0]*L4PortBits+:L4PortBits] = table_boundary;
          end

          vfw_ram_1r1w #(
              .WIDTH      (DeepWidth),
              .DEPTH      (Depth),
              .FORCE_MACRO(1'b1)
          ) u_level (
              .clk  (clk),
              .read (search_read || table_read),
              .raddr(raddr),
              .rdata(rdata[g]),
              .write(deep_write_field[f][g] && mine),
              .waddr(Bits'(deep_addr)),
              .wdata(wdata)
          );

          assign deep_meet[level][f][g] = (search_read || table_read)
                                        && deep_write_field[f][g] && mine;
        end

        assign boundary = rdata[generation][entry*L4PortBits+:L4PortBits];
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

  // Stage data is loaded every cycle and read only where its valid is set
  always_ff @(posedge clk) begin
    stage_q <= stage_next;
  end

  // Searches in flight per generation
  always_comb begin
    search_busy = '0;
    for (int n = 0; n <= Levels; n++) begin
      if (stage_valid[n]) begin
        search_busy[stage_q[n].generation] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Row pointers
  // ==========================================================================

  // Word interval[7:3] holds eight pointers. It is read from stage 7 while
  // level 7 compares, and that compare picks the last bit.
  logic [1:0][AclRowBits-1:0] pointer_rdata;

  for (genvar f = 0; f < 2; f++) begin : g_pointer
    logic [1:0][DeepWidth-1:0] rdata;
    logic [2:0]                entry;
    logic                      generation;

    assign entry      = stage_q[Levels].interval[f][2:0];
    assign generation = stage_q[Levels].generation;

    for (genvar g = 0; g < 2; g++) begin : g_generation
      logic [DeepWidth-1:0] wdata;
      logic [ DeepBits-1:0] raddr;
      logic                 table_read;
      logic                 search_read;

      assign table_read = deep_read_field[f][g] && pointer_write;
      assign search_read = stage_valid[Levels-1] && (stage_q[Levels-1].generation == g[0]);
      assign raddr = table_read ? deep_addr : stage_q[Levels-1].interval[f][AclIntervalBits-1:3];

      always_comb begin
        wdata = rdata[g];
        wdata[table_index[2:0]*AclRowBits+:AclRowBits] = table_row;
      end

      vfw_ram_1r1w #(
          .WIDTH      (DeepWidth),
          .DEPTH      (DeepDepth),
          .FORCE_MACRO(1'b1)
      ) u_pointer (
          .clk  (clk),
          .read (search_read || table_read),
          .raddr(raddr),
          .rdata(rdata[g]),
          .write(deep_write_field[f][g] && pointer_write),
          .waddr(deep_addr),
          .wdata(wdata)
      );

      assign pointer_meet[f][g] = (search_read || table_read)
                                && deep_write_field[f][g] && pointer_write;
    end

    assign pointer_rdata[f] = rdata[generation][entry*AclRowBits+:AclRowBits];
  end

  // ==========================================================================
  // Row store, one entry per tag
  // ==========================================================================

  // Tags with the top bit set are the sweeper's. Its lookups go one at a
  // time, so one register beside the macro holds its entry.
  logic [StoreWidth-1:0] store_rdata;
  logic [StoreWidth-1:0] store_wdata;
  logic [StoreWidth-1:0] sweep_entry_q;
  logic                  sweep_read_q;
  logic [StoreWidth-1:0] entry_rdata;

  assign store_wdata = {stage_q[Levels].generation, pointer_rdata[1], pointer_rdata[0]};

  vfw_ram_1r1w #(
      .WIDTH      (StoreWidth),
      .DEPTH      (StoreDepth),
      .FORCE_MACRO(1'b1)
  ) u_store (
      .clk  (clk),
      .read (lookup_read && !lookup_tag[AclStoreTagBits]),
      .raddr(lookup_tag[AclStoreTagBits-1:0]),
      .rdata(store_rdata),
      .write(stage_valid[Levels] && !stage_q[Levels].tag[AclStoreTagBits]),
      .waddr(stage_q[Levels].tag[AclStoreTagBits-1:0]),
      .wdata(store_wdata)
  );

  always_ff @(posedge clk) begin
    if (stage_valid[Levels] && stage_q[Levels].tag[AclStoreTagBits]) begin
      sweep_entry_q <= store_wdata;
    end
    if (lookup_read) begin
      sweep_read_q <= lookup_tag[AclStoreTagBits];
    end
  end

  assign entry_rdata       = sweep_read_q ? sweep_entry_q : store_rdata;
  assign lookup_row[0]     = entry_rdata[AclRowBits-1:0];
  assign lookup_row[1]     = entry_rdata[2*AclRowBits-1:AclRowBits];
  assign lookup_generation = entry_rdata[StoreWidth-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_write |-> table_index < AclIntervalBits'(CFG.intervals - 1));

  // The late write of a macro level uses the write registers of its
  // command, so the next boundary command must not load them before it.
  a_boundary_writes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) level_write_q |-> !boundary_write);

  a_one_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(boundary_write && pointer_write));

  a_deep_read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) deep_read |-> !deep_busy);

  a_deep_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) deep_write |-> $past(deep_read));

  // The store macro returns an unknown word when a tag is read and written
  // in the same cycle, so a search result must not land in the cycle after
  // a lookup of the same tag is accepted, when that lookup reads it.
  a_store_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_read && stage_valid[Levels] |-> lookup_tag != stage_q[Levels].tag);

  // Deep and pointer macros answer a read of the word being written with an
  // unknown word, and the write back waits for a cycle that no search of
  // its generation reads.
  a_deep_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) deep_meet == '0);

  a_pointer_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_meet == '0);

  // Levels 0 to 2 give the old word in the cycle they are written, and a
  // search that spans a table write mixes two tables. Such a search may land
  // only in an entry that no lookup reads before the tag is searched again.
  logic [     1:0] table_written;
  logic [Levels:0] search_met_q;
  logic            entry_met_q   [2**(AclStoreTagBits+1)];

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      table_written[g] = ((level_write_q || level_late_q) && (level_generation_q == 1'(g)))
          || (deep_write && (table_generation == 1'(g)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_met_q <= '0;
      for (int t = 0; t < 2 ** (AclStoreTagBits + 1); t++) begin
        entry_met_q[t] <= 1'b0;
      end
    end else begin
      search_met_q[0] <= table_written[stage_next[0].generation];
      for (int n = 0; n < Levels; n++) begin
        search_met_q[n+1] <= search_met_q[n] || table_written[stage_q[n].generation];
      end
      if (stage_valid[Levels]) begin
        entry_met_q[stage_q[Levels].tag] <= search_met_q[Levels];
      end
    end
  end

  a_lookup_reads_settled_search :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> !entry_met_q[lookup_tag]);

  a_store_writes_searches :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid |-> ##(AclSearchDistance - 1) stage_valid[Levels]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
