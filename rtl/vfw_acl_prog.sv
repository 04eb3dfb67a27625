// ============================================================================
// vfw_acl_prog.sv : programming command sequencer
// ============================================================================

module vfw_acl_prog
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG    = VfwCfgDefault,
    parameter  type         cmd_t  = vfw_acl_cmd_t,
    localparam int unsigned Groups = CFG.rules / AclGroupRules
) (
    input logic clk,
    input logic rst_n,

    input  logic cmd_valid,
    output logic cmd_ready,
    input  cmd_t cmd,
    output logic cmd_done,

    input logic table_done,

    input logic              slice_busy,
    input logic [Groups-1:0] bank_busy,

    output logic                    slice_write,
    output logic [             3:0] slice_write_row,
    output logic [AclGroupBits-1:0] slice_group,

    output logic                                 row_read,
    output logic                                 row_write,
    output logic                                 row_hold,
    output logic                                 row_masked,
    output logic              [AclGroupBits-1:0] row_bank,
    output logic              [  AclRowBits-1:0] row_raddr,
    output vfw_acl_row_mode_e                    row_mode,

    output logic boundary_write,
    output logic pointer_write,
    output logic member_write,
    output logic action_write
);

  // ==========================================================================
  // Column position
  // ==========================================================================

  // A column write sets one slice row per idle cycle, all slices at once
  logic [3:0] position_row_q;
  logic       position_last;
  logic       column_step;

  assign position_last = position_row_q == 4'd15;

  // ==========================================================================
  // Step state
  // ==========================================================================

  // A row read-modify-write needs its read and its write in two idle cycles
  // of the bank in a row. When a lookup takes the second cycle the read is
  // repeated. A masked copy first reads the target row into a holding
  // register, which keeps it across any wait.
  logic                    read_done_q;
  logic                    read_done_next;
  logic                    target_held_q;
  logic [             3:0] step_q;
  logic                    finish;
  logic                    step_last;
  logic [AclGroupBits-1:0] slot_group;
  logic                    target_busy;

  assign slot_group = cmd.slot[RuleBits-1-:AclGroupBits];

  always_comb begin
    slice_write     = 1'b0;
    slice_write_row = position_row_q;
    slice_group     = slot_group;
    row_read        = 1'b0;
    row_write       = 1'b0;
    row_hold        = 1'b0;
    row_masked      = 1'b0;
    row_bank        = slot_group;
    row_raddr       = cmd.row;
    row_mode        = ACL_ROW_BIT;
    boundary_write  = 1'b0;
    pointer_write   = 1'b0;
    member_write    = 1'b0;
    action_write    = 1'b0;
    finish          = 1'b0;
    step_last       = 1'b1;
    target_busy     = 1'b0;
    read_done_next  = 1'b0;
    column_step     = 1'b0;

    // The command stays on the port through its completion cycle, when it
    // is not run again.
    if (cmd_valid && !cmd_done) begin
      unique case (cmd.op)
        ACL_CMD_COLUMN: begin
          target_busy = slice_busy;
          column_step = !target_busy;
          slice_write = column_step;
        end
        ACL_CMD_ROW_BIT: begin
          target_busy = |(bank_busy & (Groups'(1) << row_bank));
          row_read    = !target_busy && !read_done_q;
          row_write   = !target_busy && read_done_q;
        end
        ACL_CMD_ROW_WORD: begin
          row_mode    = ACL_ROW_WORD;
          target_busy = |(bank_busy & (Groups'(1) << row_bank));
          row_write   = !target_busy;
        end
        ACL_CMD_ROW_COPY: begin
          row_mode    = ACL_ROW_COPY;
          row_masked  = cmd.bit_value;
          row_bank    = AclGroupBits'(step_q);
          target_busy = |(bank_busy & (Groups'(1) << row_bank));
          step_last   = 32'(step_q) == Groups - 1;
          if (row_masked && !target_held_q) begin
            row_hold = !target_busy;
            row_read = !target_busy;
          end else begin
            row_raddr = cmd.source_row;
            row_read  = !target_busy && !read_done_q;
            row_write = !target_busy && read_done_q;
          end
        end
        ACL_CMD_BOUNDARY: boundary_write = 1'b1;
        ACL_CMD_POINTER:  pointer_write = 1'b1;
        ACL_CMD_MEMBER:   member_write = 1'b1;
        default:          action_write = 1'b1;
      endcase

      read_done_next = row_read && !row_hold;
      finish = table_done || member_write || action_write
            || (slice_write && position_last)
            || (row_write && step_last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q    <= 1'b0;
      target_held_q  <= 1'b0;
      step_q         <= '0;
      cmd_done       <= 1'b0;
      position_row_q <= '0;
    end else begin
      read_done_q <= read_done_next;
      cmd_done    <= finish;

      if (row_hold) begin
        target_held_q <= 1'b1;
      end else if (row_write || finish) begin
        target_held_q <= 1'b0;
      end

      if (finish) begin
        step_q <= '0;
      end else if (row_write) begin
        step_q <= step_q + 4'd1;
      end

      if (finish) begin
        position_row_q <= '0;
      end else if (column_step) begin
        position_row_q <= position_row_q + 4'd1;
      end
    end
  end

  // Ready is the registered completion, so no input reaches it through
  // logic. Each command takes one cycle more than its writes.
  assign cmd_ready = cmd_done;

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

  a_done_with_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_valid);

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && cmd == cmd_past);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_write && row_mode != ACL_ROW_WORD |-> read_done_q);

  a_masked_copy_held :
  assert property (@(posedge clk) disable iff (!rst_n) row_write && row_masked |-> target_held_q);

  a_no_slice_access_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) slice_busy |-> !slice_write);

  a_no_bank_access_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(bank_busy & (Groups'(1) << row_bank)) |-> !(row_read || row_write));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
