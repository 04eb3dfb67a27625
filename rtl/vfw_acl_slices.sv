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

    input logic                                prog_write,
    input logic             [             3:0] prog_write_row,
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

  // A column write sets the rule's bit in one row of every slice at once,
  // under the bit mask of the register-file macros, so no word is read
  // back and changed.
  logic [    AclSlices-1:0][AclGroupRules-1:0] slice_rdata;
  logic [AclGroupRules-1:0]                    bit_select;
  logic [SliceAddrBits-1:0]                    write_addr;

  assign bit_select = AclGroupRules'(1) << prog_bit;
  assign write_addr = SliceAddrBits'(32'(prog_write_row) * Groups + 32'(prog_group));

  for (genvar s = 0; s < AclSlices; s++) begin : g_slice
    logic                     column_bit;
    logic [SliceAddrBits-1:0] read_addr;

    assign column_bit = ((prog_write_row ^ value_nibble[s]) & mask_nibble[s]) == 4'h0;
    assign read_addr  = SliceAddrBits'(32'(key_nibble[s]) * Groups + 32'(lookup_group));

    vfw_ram_1r1w_mask #(
        .WIDTH      (AclGroupRules),
        .DEPTH      (Depth),
        .FORCE_MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .read (lookup_read),
        .raddr(read_addr),
        .rdata(slice_rdata[s]),
        .write(prog_write),
        .waddr(write_addr),
        .wdata({AclGroupRules{column_bit}}),
        .wmask(bit_select)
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
  // A lookup would read an unknown word where it meets a write of the same
  // row, so the sequencer writes only in idle cycles.
  a_no_write_under_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_read |-> !prog_write);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
