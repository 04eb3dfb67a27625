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
    input logic             [             3:0] prog_row,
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
  // Slice RAMs
  // ==========================================================================

  logic [    AclSlices-1:0][AclGroupRules-1:0] slice_rdata;
  logic [AclGroupRules-1:0]                    bit_select;
  logic [SliceAddrBits-1:0]                    prog_addr;
  logic                                        enable;

  assign bit_select = AclGroupRules'(1) << prog_bit;
  assign prog_addr  = SliceAddrBits'(32'(prog_row) * Groups + 32'(prog_group));
  assign enable     = lookup_read | prog_read | prog_write;

  for (genvar s = 0; s < AclSlices; s++) begin : g_slice
    logic [SliceAddrBits-1:0] addr;
    logic [AclGroupRules-1:0] wdata;
    logic                     column_bit;

    assign addr = lookup_read ? SliceAddrBits'(32'(key_nibble[s]) * Groups + 32'(lookup_group))
                              : prog_addr;

    // The write follows its read by one cycle and takes the read data
    // straight from the macro, because the macro has no write mask.
    assign column_bit = ((prog_row ^ value_nibble[s]) & mask_nibble[s]) == 4'h0;
    assign wdata = (slice_rdata[s] & ~bit_select) | (bit_select & {AclGroupRules{column_bit}});

    vfw_ram_1p #(
        .WIDTH      (AclGroupRules),
        .DEPTH      (Depth),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk   (clk),
        .enable(enable),
        .write (prog_write),
        .addr  (addr),
        .wdata (wdata),
        .rdata (slice_rdata[s])
    );
  end

  // ==========================================================================
  // First AND level, per cluster of eight slices
  // ==========================================================================

  logic read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= lookup_read;
    end
  end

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
      if (read_q) begin
        cluster_q[c] <= product;
      end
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

  a_read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(prog_read && prog_write));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
