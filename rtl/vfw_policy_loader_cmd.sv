// ============================================================================
// vfw_policy_loader_cmd.sv : loader ACL programming commands
// ============================================================================

module vfw_policy_loader_cmd
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  type         cmd_t     = vfw_acl_cmd_t,
    localparam int unsigned IndexBits = AclIntervalBits + 1
) (
    input logic clk,
    input logic rst_n,

    input vfw_load_step_e step,

    // Table writes
    input logic                       generation,
    input logic                       table_generation,
    input logic                       field,
    input logic [      IndexBits-1:0] index,
    input logic [AclIntervalBits-1:0] table_last,
    input logic [     L4PortBits-1:0] entry_start,
    input logic [     AclRowBits-1:0] entry_row,

    // Group membership
    input logic [ AclGroupBits-1:0] group,
    input logic                     copy_live,
    input logic [AclGroupRules-1:0] live_group,

    // Rule of ADD and REMOVE
    input logic             [  RuleBits-1:0] slot,
    input logic             [L4PortBits-1:0] low,
    input logic             [L4PortBits-1:0] high,
    input logic                              upper,
    input logic             [AclRowBits-1:0] split_source,
    input logic             [AclRowBits-1:0] split_row,
    input vfw_acl_ternary_t                  value,
    input vfw_acl_ternary_t                  mask,
    input vfw_action_e                       action,
    input logic                              mirror,

    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    output logic cmd_fire
);

  localparam logic [L4PortBits-1:0] PortTop = '1;

  logic cmd_want;
  cmd_t cmd_next;
  logic cmd_valid_q;
  cmd_t cmd_q;
  logic in_range;

  assign in_range = (entry_start >= low) && (entry_start <= high);

  // ==========================================================================
  // Command of each step
  // ==========================================================================

  always_comb begin
    cmd_want            = 1'b1;
    cmd_next            = '0;
    cmd_next.field      = field;
    cmd_next.generation = !generation;
    cmd_next.slot       = slot;
    unique case (step)
      STEP_TABLE_POINTER: begin
        cmd_next.op         = ACL_CMD_POINTER;
        cmd_next.generation = table_generation;
        cmd_next.index      = AclIntervalBits'(index);
        cmd_next.row        = entry_row;
      end
      STEP_TABLE_BOUNDARY: begin
        cmd_next.op         = ACL_CMD_BOUNDARY;
        cmd_next.generation = table_generation;
        cmd_next.index      = AclIntervalBits'(index - 1'b1);
        cmd_next.boundary   = (index <= IndexBits'(table_last)) ? entry_start : PortTop;
      end
      STEP_GROUP: begin
        cmd_next.op    = ACL_CMD_MEMBER;
        cmd_next.field = 1'b1;
        cmd_next.slot  = RuleBits'(32'(group) * AclGroupRules);
        cmd_next.word  = copy_live ? live_group : '0;
      end
      STEP_SCAN_BIT: begin
        cmd_next.op        = ACL_CMD_ROW_BIT;
        cmd_next.row       = entry_row;
        cmd_next.bit_value = in_range;
      end
      STEP_SPLIT_COPY: begin
        cmd_next.op         = ACL_CMD_ROW_COPY;
        cmd_next.source_row = split_source;
        cmd_next.row        = split_row;
        cmd_next.bit_value  = 1'b1;
      end
      STEP_SPLIT_BIT: begin
        cmd_next.op        = ACL_CMD_ROW_BIT;
        cmd_next.row       = split_row;
        cmd_next.bit_value = !upper;
      end
      STEP_COLUMN: begin
        cmd_next.op    = ACL_CMD_COLUMN;
        cmd_next.value = value;
        cmd_next.mask  = mask;
      end
      STEP_ACTION: begin
        cmd_next.op     = ACL_CMD_ACTION;
        cmd_next.action = action;
        cmd_next.mirror = mirror;
      end
      // One slot, so field stays clear: with it set the whole group is written
      STEP_MEMBER: begin
        cmd_next.op        = ACL_CMD_MEMBER;
        cmd_next.field     = 1'b0;
        cmd_next.bit_value = 1'b1;
      end
      STEP_REMOVE: begin
        cmd_next.op    = ACL_CMD_MEMBER;
        cmd_next.field = 1'b0;
      end
      default: cmd_want = 1'b0;
    endcase
  end

  // ==========================================================================
  // Command register
  // ==========================================================================

  // The command is taken into a register when its step begins and held
  // until the ACL has run it.
  assign cmd_fire  = cmd_valid_q && cmd_ready;
  assign cmd_valid = cmd_valid_q;
  assign cmd       = cmd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_fire) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_want) begin
      cmd_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!cmd_valid_q && cmd_want) begin
      cmd_q <= cmd_next;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  cmd_t cmd_past;

  always_ff @(posedge clk) begin
    cmd_past <= cmd;
  end

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && cmd == cmd_past)
  else $error("ACL command changed before it was taken");

  a_step_keeps_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_want)
  else $error("step left before its command was taken");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
