// ============================================================================
// vfw_acl_slices.sv : ternary slice bit-vector RAMs
// ============================================================================

module vfw_acl_slices
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    localparam int unsigned Groups        = CFG.rules / AclGroupRules,
    localparam int unsigned Depth         = AclSliceRows * Groups,
    localparam int unsigned SliceAddrBits = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic                                lookup_read,
    input logic             [AclGroupBits-1:0] lookup_group,
    input vfw_acl_ternary_t                    lookup_key,

    input logic                                prog_read,
    input logic                                prog_write,
    input logic             [             3:0] prog_read_row,
    input logic             [AclBlockBits-1:0] prog_read_block,
    input logic             [             3:0] prog_write_row,
    input logic             [AclBlockBits-1:0] prog_write_block,
    input logic             [AclGroupBits-1:0] prog_group,
    input logic             [             7:0] prog_bit,
    input vfw_acl_ternary_t                    prog_value,
    input vfw_acl_ternary_t                    prog_mask,

    output logic [AclClusters-1:0][AclGroupRules-1:0] cluster_q
);

  logic [AclSlices-1:0][3:0] key_nibble;
  logic [AclSlices-1:0][3:0] value_nibble;
  logic [AclSlices-1:0][3:0] mask_nibble;

  assign key_nibble   = lookup_key;
  assign value_nibble = prog_value;
  assign mask_nibble  = prog_mask;

  // ==========================================================================
  // Held block
  // ==========================================================================

  // The words of the block read in the last cycle are on the macro outputs
  // now, and are kept here for a write in a later idle cycle.
  logic [     AclSlices-1:0][AclGroupRules-1:0] slice_rdata;
  logic                                         prog_read_q;
  logic [  AclBlockBits-1:0]                    prog_read_block_q;
  logic [AclBlockSlices-1:0][AclGroupRules-1:0] held_q;
  logic [AclBlockSlices-1:0][AclGroupRules-1:0] block_rdata;

  always_comb begin
    block_rdata = '0;
    for (int b = 0; b < AclBlocks; b++) begin
      if (32'(prog_read_block_q) == b) begin
        block_rdata = slice_rdata[b*AclBlockSlices+:AclBlockSlices];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_read_q <= 1'b0;
    end else begin
      prog_read_q <= prog_read;
    end
  end

  always_ff @(posedge clk) begin
    if (prog_read) begin
      prog_read_block_q <= prog_read_block;
    end
    if (prog_read_q) begin
      held_q <= block_rdata;
    end
  end

  // ==========================================================================
  // Block write data
  // ==========================================================================

  // Only one block is written at a time, so each lane builds one word and
  // every slice of that lane takes it. A write in the cycle after its read
  // takes the word straight from the macros, because the holding register
  // is loaded only at the end of it.
  logic [ AclGroupRules-1:0]                    bit_select;
  logic [AclBlockSlices-1:0][              3:0] write_value;
  logic [AclBlockSlices-1:0][              3:0] write_mask;
  logic [AclBlockSlices-1:0][AclGroupRules-1:0] lane_wdata;

  assign bit_select = AclGroupRules'(1) << prog_bit;

  always_comb begin
    write_value = '0;
    write_mask  = '0;
    for (int b = 0; b < AclBlocks; b++) begin
      if (32'(prog_write_block) == b) begin
        write_value = value_nibble[b*AclBlockSlices+:AclBlockSlices];
        write_mask  = mask_nibble[b*AclBlockSlices+:AclBlockSlices];
      end
    end
  end

  for (genvar l = 0; l < AclBlockSlices; l++) begin : g_lane
    logic [AclGroupRules-1:0] old_word;
    logic                     column_bit;

    assign old_word = prog_read_q ? block_rdata[l] : held_q[l];
    assign column_bit = ((prog_write_row ^ write_value[l]) & write_mask[l]) == 4'h0;
    assign lane_wdata[l] = (old_word & ~bit_select) | (bit_select & {AclGroupRules{column_bit}});
  end

  // ==========================================================================
  // Slice RAMs
  // ==========================================================================

  logic [SliceAddrBits-1:0] read_addr;
  logic [SliceAddrBits-1:0] write_addr;

  assign read_addr  = SliceAddrBits'(32'(prog_read_row) * Groups + 32'(prog_group));
  assign write_addr = SliceAddrBits'(32'(prog_write_row) * Groups + 32'(prog_group));

  for (genvar s = 0; s < AclSlices; s++) begin : g_slice
    localparam int unsigned Block = s / AclBlockSlices;
    localparam int unsigned Lane = s % AclBlockSlices;

    logic                     reading;
    logic                     writing;
    logic                     enable;
    logic [SliceAddrBits-1:0] addr;

    assign reading = prog_read && (32'(prog_read_block) == Block);
    assign writing = prog_write && (32'(prog_write_block) == Block);
    assign enable = lookup_read || reading || writing;
    assign addr    = lookup_read ? SliceAddrBits'(32'(key_nibble[s]) * Groups + 32'(lookup_group))
                   : (writing ? write_addr : read_addr);

    vfw_ram_1p #(
        .WIDTH      (AclGroupRules),
        .DEPTH      (Depth),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk   (clk),
        .enable(enable),
        .write (writing),
        .addr  (addr),
        .wdata (lane_wdata[Lane]),
        .rdata (slice_rdata[s])
    );
  end

  // ==========================================================================
  // First AND level, per cluster of slices
  // ==========================================================================

  // The products are loaded every cycle. The match stage reads them only in
  // the cycle after a lookup read, so no enable is needed.
  for (genvar c = 0; c < AclClusters; c++) begin : g_cluster
    localparam int unsigned First = c * AclClusterSlices;
    localparam int unsigned Last =
        (First + AclClusterSlices > AclSlices) ? AclSlices : First + AclClusterSlices;

    logic [AclGroupRules-1:0] product;

    always_comb begin
      product = '1;
      for (int s = First; s < Last; s++) begin
        product &= slice_rdata[s];
      end
    end

    always_ff @(posedge clk) begin
      cluster_q[c] <= product;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_no_write_under_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> !(prog_read || prog_write));

  a_read_and_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_read && prog_write |-> prog_read_block != prog_write_block);

  a_write_of_held_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_write && prog_read_q |-> prog_write_block == prog_read_block_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
