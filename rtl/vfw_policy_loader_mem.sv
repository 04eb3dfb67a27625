// ============================================================================
// vfw_policy_loader_mem.sv : loader interval lists and slot ranges
// ============================================================================

module vfw_policy_loader_mem
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    localparam int unsigned SlotIndexBits = $clog2(CFG.rules),
    localparam int unsigned IndexBits     = AclIntervalBits + 1,
    localparam int unsigned EntryAddrBits = 2 + AclIntervalBits,
    localparam int unsigned RangeBits     = 4 * L4PortBits
) (
    input logic clk,
    input logic rst_n,

    input vfw_load_step_e                       step,
    input logic                                 removing,
    input logic                                 generation,
    input logic                                 table_generation,
    input logic                                 field,
    input logic           [      IndexBits-1:0] index,
    input logic           [AclIntervalBits-1:0] write_index,
    input logic           [AclIntervalBits-1:0] table_last,
    input logic           [AclIntervalBits-1:0] field_last,

    // Entry whose uses change, and the entries an ADD inserts
    input logic [AclIntervalBits-1:0]                 use_index,
    input logic                                       low_pending,
    input logic                                       past_pending,
    input logic [AclIntervalBits-1:0]                 low_index,
    input logic [AclIntervalBits-1:0]                 past_index,
    input logic [     L4PortBits-1:0]                 low_start,
    input logic [     L4PortBits-1:0]                 past_start,
    input logic [                1:0][AclRowBits-1:0] new_row,

    output logic [L4PortBits-1:0] entry_start,
    output logic [AclRowBits-1:0] entry_row,
    output logic                  entry_read,
    output logic                  entry_write,
    output logic                  entry_drop,
    output logic                  insert_upper,

    // Port ranges of every slot, for REMOVE
    input  logic                     range_read,
    input  logic                     range_write,
    input  logic [SlotIndexBits-1:0] slot,
    input  logic [    RangeBits-1:0] range_wdata,
    output logic [    RangeBits-1:0] range_rdata
);

  localparam int unsigned UseBits = RuleBits + 1;

  vfw_load_interval_t entry_rdata;

  assign entry_start = entry_rdata.start;
  assign entry_row   = entry_rdata.row;

  logic                                     shadow;
  logic                                     live;
  logic               [  EntryAddrBits-1:0] entry_raddr;
  logic               [  EntryAddrBits-1:0] entry_waddr;
  vfw_load_interval_t                       entry_wdata;
  logic               [AclIntervalBits-1:0] table_entry;
  logic                                     insert_lower;

  assign shadow = !generation;
  assign live   = generation;

  // ==========================================================================
  // Memories
  // ==========================================================================

  // Intervals addressed {generation, field, index}
  vfw_ram_1r1w #(
      .WIDTH($bits(vfw_load_interval_t)),
      .DEPTH(2 ** EntryAddrBits)
  ) u_intervals (
      .clk  (clk),
      .read (entry_read),
      .raddr(entry_raddr),
      .rdata(entry_rdata),
      .write(entry_write),
      .waddr(entry_waddr),
      .wdata(entry_wdata)
  );

  vfw_ram_1r1w #(
      .WIDTH(RangeBits),
      .DEPTH(CFG.rules)
  ) u_ranges (
      .clk  (clk),
      .read (range_read),
      .raddr(slot),
      .rdata(range_rdata),
      .write(range_write),
      .waddr(slot),
      .wdata(range_wdata)
  );

  // ==========================================================================
  // Interval ports of each step
  // ==========================================================================

  // Past the last interval the table repeats the last one
  assign table_entry  = (index > IndexBits'(table_last)) ? table_last : AclIntervalBits'(index);

  assign insert_upper = past_pending && (past_index == AclIntervalBits'(index));
  assign insert_lower = !past_pending && low_pending && (low_index == AclIntervalBits'(index));
  assign entry_drop   = (step == STEP_USE_WRITE) && removing && (entry_rdata.uses == UseBits'(1));

  always_comb begin
    entry_read  = 1'b0;
    entry_raddr = {shadow, field, AclIntervalBits'(index)};
    entry_write = 1'b0;
    entry_waddr = {shadow, field, write_index};
    entry_wdata = entry_rdata;
    unique case (step)
      STEP_INIT: begin
        entry_write = 1'b1;
        entry_waddr = {index[1:0], AclIntervalBits'(0)};
        entry_wdata = '0;
      end
      STEP_TABLE_READ: begin
        entry_read  = 1'b1;
        entry_raddr = {table_generation, field, table_entry};
      end
      STEP_FRESH: begin
        entry_write = 1'b1;
        entry_waddr = {shadow, index[0], AclIntervalBits'(0)};
        entry_wdata = '0;
      end
      STEP_COPY_READ: begin
        entry_read  = 1'b1;
        entry_raddr = {live, field, AclIntervalBits'(index)};
      end
      STEP_COPY_WRITE: begin
        entry_write = 1'b1;
        entry_waddr = {shadow, field, AclIntervalBits'(index)};
      end
      STEP_SCAN_READ:  entry_read = 1'b1;
      STEP_USE_READ: begin
        entry_read  = 1'b1;
        entry_raddr = {shadow, field, use_index};
      end
      STEP_USE_WRITE: begin
        entry_write      = !entry_drop;
        entry_waddr      = {shadow, field, use_index};
        entry_wdata.uses = removing ? entry_rdata.uses - 1'b1 : entry_rdata.uses + 1'b1;
      end
      STEP_MERGE_STEP: begin
        if (insert_upper) begin
          entry_write = 1'b1;
          entry_wdata = '{start: past_start, row: new_row[1], uses: UseBits'(1)};
        end else if (insert_lower) begin
          entry_write = 1'b1;
          entry_wdata = '{start: low_start, row: new_row[0], uses: UseBits'(1)};
        end else if (past_pending || low_pending) begin
          entry_read = 1'b1;
        end
      end
      STEP_MERGE_MOVE: entry_write = 1'b1;
      STEP_SHIFT_READ: begin
        entry_read  = index < IndexBits'(field_last);
        entry_raddr = {shadow, field, AclIntervalBits'(index + 1'b1)};
      end
      STEP_SHIFT_WRITE: begin
        entry_write = 1'b1;
        entry_waddr = {shadow, field, AclIntervalBits'(index)};
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_no_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_read && entry_write && entry_raddr == entry_waddr))
  else $error("interval memory read and written at one address");

  a_no_same_range :
  assert property (@(posedge clk) disable iff (!rst_n) !(range_read && range_write))
  else $error("slot range read and written at once");

  a_use_count_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == STEP_USE_WRITE |-> entry_rdata.uses != '0)
  else $error("boundary with no recorded use");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
