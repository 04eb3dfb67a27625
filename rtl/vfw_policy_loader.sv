// ============================================================================
// vfw_policy_loader.sv : rule staging, ACL programming and commit
// ============================================================================

module vfw_policy_loader
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    parameter  type         reg_req_t     = vfw_reg_req_t,
    parameter  type         reg_rsp_t     = vfw_reg_rsp_t,
    parameter  type         cmd_t         = vfw_acl_cmd_t,
    localparam int unsigned Groups        = CFG.rules / AclGroupRules,
    localparam int unsigned SlotIndexBits = $clog2(CFG.rules),
    localparam int unsigned SlotCountBits = SlotIndexBits + 1
) (
    input logic clk,
    input logic rst_n,

    // Register window RegLoaderBase to RegLoaderLast
    input  logic     reg_valid,
    output logic     reg_ready,
    input  reg_req_t reg_req,
    output logic     reg_rsp_valid,
    output reg_rsp_t reg_rsp,

    // ACL programming
    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    input  logic cmd_done,

    // Generation in force, and lookups still in flight per generation
    output logic       generation,
    input  logic [1:0] generation_busy,

    // Commit walk by the sweeper, after the old generation has drained
    input  logic revalidate,
    output logic walk_start,
    output logic walk_revalidate,
    input  logic walk_done,

    // Rule counters of a slot taken by a new rule
    output logic                clear_valid,
    input  logic                clear_ready,
    output logic [RuleBits-1:0] clear_slot
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned Rows          = AclPortRows;
  localparam int unsigned MaxBoundaries = AclPortRows - 1;
  localparam int unsigned EntryBits     = L4PortBits + AclRowBits;
  localparam int unsigned EntryAddrBits = 2 + AclIntervalBits;
  localparam int unsigned RowCountBits  = AclRowBits + 1;
  localparam logic [L4PortBits-1:0] PortTop = '1;
  // verilog_format: on

  // One interval of a field: its first port and its row
  typedef struct packed {
    logic [L4PortBits-1:0] start;
    logic [AclRowBits-1:0] row;
  } vfw_interval_t;

  typedef enum logic [4:0] {
    STEP_IDLE,
    STEP_INIT,
    STEP_TABLE_READ,
    STEP_TABLE_LATCH,
    STEP_TABLE_POINTER,
    STEP_TABLE_BOUNDARY,
    STEP_FLIP,
    STEP_DRAIN,
    STEP_WALK,
    STEP_WALK_WAIT,
    STEP_GROUP,
    STEP_FRESH,
    STEP_COPY_READ,
    STEP_COPY_WRITE,
    STEP_SCAN_READ,
    STEP_SCAN_LATCH,
    STEP_SCAN_BIT,
    STEP_CHECK,
    STEP_SETTLE,
    STEP_ALLOC,
    STEP_SPLIT_COPY,
    STEP_SPLIT_BIT,
    STEP_MERGE_STEP,
    STEP_MERGE_MOVE,
    STEP_COLUMN,
    STEP_ACTION,
    STEP_MEMBER,
    STEP_CLEAR,
    STEP_REMOVE
  } vfw_load_state_e;

  // ==========================================================================
  // Staging registers
  // ==========================================================================

  logic [RuleBits-1:0]       rule_slot_q;
  logic [         2:0]       rule_action_q;
  logic [         3:0][31:0] src_q;
  logic [         3:0][31:0] src_mask_q;
  logic [         3:0][31:0] dst_q;
  logic [         3:0][31:0] dst_mask_q;
  logic [        31:0]       misc_q;
  logic [        31:0]       misc_mask_q;
  logic [         1:0][31:0] range_q;

  // Bits of RULE_MISC that hold a field
  localparam logic [31:0] MiscBits = 32'h000F_FF0F;

  function automatic vfw_acl_ternary_t ternary(logic [3:0][31:0] src, logic [3:0][31:0] dst,
                                               logic [3:0] zone, logic [7:0] protocol,
                                               logic [3:0] flags);
    vfw_acl_ternary_t value;
    value.zone     = zone;
    value.protocol = protocol;
    value.src_addr = src;
    value.dst_addr = dst;
    value.flags    = flags;
    return value;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? new_value[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  vfw_load_state_e                                                             state_q;
  vfw_load_cmd_e                                                               op_q;
  logic                                                                        busy_q;
  logic                                                                        open_q;
  logic                                                                        fresh_q;
  logic                                                                        draining_q;
  logic                                                                        generation_q;
  vfw_load_error_e                                                             result_q;
  logic            [             15:0]                                         commits_q;

  // Membership and interval rows of both generations, as written to the ACL
  logic            [              1:0][    CFG.rules-1:0]                      member_q;
  logic            [              1:0][              1:0][           Rows-1:0] used_q;
  logic            [              1:0][              1:0][AclIntervalBits-1:0] last_q;
  logic            [              1:0][SlotCountBits-1:0]                      member_count_q;
  logic            [SlotCountBits-1:0]                                         both_members_q;
  logic            [              1:0][              1:0][   RowCountBits-1:0] used_count_q;
  logic            [              1:0][ RowCountBits-1:0]                      both_rows_q;

  logic                                                                        shadow;
  logic                                                                        live;

  assign shadow = !generation_q;
  assign live   = generation_q;

  // ==========================================================================
  // Free slots and rows
  // ==========================================================================

  logic [SlotCountBits-1:0]                   free_slots;
  logic [              1:0][RowCountBits-1:0] free_rows;

  assign free_slots = SlotCountBits'(CFG.rules) - member_count_q[0] - member_count_q[1]
                    + both_members_q;

  // A fresh build may take any row its own intervals leave, an edit build
  // only the rows that neither generation uses.
  for (genvar f = 0; f < 2; f++) begin : g_free_rows
    assign free_rows[f] = (open_q && fresh_q)
        ? RowCountBits'(Rows) - used_count_q[shadow][f]
        : RowCountBits'(Rows) - used_count_q[0][f] - used_count_q[1][f] + both_rows_q[f];
  end

  // ==========================================================================
  // Register window
  // ==========================================================================

  logic                                accept;
  logic            [ AxilAddrBits-1:0] offset;
  logic                                staging;
  logic                                mapped;
  logic            [             31:0] read_value;
  logic                                command_write;
  logic            [              3:0] command_code;
  logic                                start;
  vfw_load_cmd_e                       start_op;
  vfw_load_error_e                     refusal;
  logic                                refused;
  logic                                slot_in_range;
  logic            [SlotIndexBits-1:0] slot_index;

  assign offset = {reg_req.addr[AxilAddrBits-1:2], 2'b00};
  assign staging = (offset >= RegRuleSlot) && (offset <= RegRuleDport);
  assign mapped  = staging || (offset == RegLoadCmd) || (offset == RegLoadStatus)
                 || (offset == RegLoadFree) || (offset == RegLoadRows);

  // A staging write waits while a command runs, because the command reads
  // the staged rule until it ends.
  assign reg_ready = !(busy_q && reg_req.write && staging);
  assign accept = reg_valid && reg_ready;

  always_comb begin
    read_value = '0;
    unique case (offset)
      RegLoadStatus: begin
        read_value[0]     = busy_q;
        read_value[1]     = open_q;
        read_value[2]     = open_q && fresh_q;
        read_value[3]     = draining_q;
        read_value[4]     = generation_q;
        read_value[11:8]  = result_q;
        read_value[31:16] = commits_q;
      end
      RegRuleSlot:     read_value = 32'(rule_slot_q);
      RegRuleAction:   read_value = 32'(rule_action_q);
      RegRuleMisc:     read_value = misc_q;
      RegRuleMiscMask: read_value = misc_mask_q;
      RegRuleSport:    read_value = range_q[0];
      RegRuleDport:    read_value = range_q[1];
      RegLoadFree:     read_value = 32'(free_slots);
      RegLoadRows:     read_value = (32'(free_rows[1]) << 16) | 32'(free_rows[0]);
      default: begin
        if (offset >= RegRuleSrcBase && offset < RegRuleSrcMask) begin
          read_value = src_q[offset[3:2]];
        end else if (offset >= RegRuleSrcMask && offset < RegRuleDstBase) begin
          read_value = src_mask_q[offset[3:2]];
        end else if (offset >= RegRuleDstBase && offset < RegRuleDstMask) begin
          read_value = dst_q[offset[3:2]];
        end else if (offset >= RegRuleDstMask && offset < RegRuleMisc) begin
          read_value = dst_mask_q[offset[3:2]];
        end
      end
    endcase
  end

  // Command decision at the write. A command that cannot run only sets the
  // result; the others start the sequencer.
  assign command_write = accept && reg_req.write && (offset == RegLoadCmd) && reg_req.strb[0];
  assign command_code  = reg_req.data[3:0];
  assign slot_in_range = 32'(rule_slot_q) < CFG.rules;
  assign slot_index    = rule_slot_q[SlotIndexBits-1:0];

  always_comb begin
    refusal  = LOAD_OK;
    start_op = vfw_load_cmd_e'(command_code);
    if (busy_q) begin
      refusal = LOAD_ERR_BUSY;
    end else begin
      unique case (command_code)
        LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT: begin
          if (open_q) begin
            refusal = LOAD_ERR_BUSY;
          end else if (draining_q) begin
            refusal = LOAD_ERR_DRAINING;
          end
        end
        LOAD_ADD: begin
          if (!open_q) begin
            refusal = LOAD_ERR_NO_BUILD;
          end else if (!slot_in_range || member_q[0][slot_index] || member_q[1][slot_index]) begin
            refusal = LOAD_ERR_SLOT;
          end else if (range_q[0][15:0] > range_q[0][31:16]
                       || range_q[1][15:0] > range_q[1][31:16]) begin
            refusal = LOAD_ERR_RANGE;
          end
        end
        LOAD_REMOVE: begin
          if (!open_q) begin
            refusal = LOAD_ERR_NO_BUILD;
          end else if (!slot_in_range || !member_q[shadow][slot_index]) begin
            refusal = LOAD_ERR_NOT_MEMBER;
          end
        end
        LOAD_COMMIT, LOAD_ABORT: begin
          if (!open_q) begin
            refusal = LOAD_ERR_NO_BUILD;
          end
        end
        default: refusal = LOAD_ERR_OP;
      endcase
    end
  end

  reg_rsp_t rsp_next;

  always_comb begin
    rsp_next       = '0;
    rsp_next.error = !mapped;
    if (!reg_req.write && mapped) begin
      rsp_next.data = read_value;
    end
  end

  assign refused = refusal != LOAD_OK;
  assign start   = command_write && !refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp_valid <= 1'b0;
      reg_rsp       <= '0;
      rule_slot_q   <= '0;
      rule_action_q <= '0;
      src_q         <= '0;
      src_mask_q    <= '0;
      dst_q         <= '0;
      dst_mask_q    <= '0;
      misc_q        <= '0;
      misc_mask_q   <= '0;
      range_q       <= '0;
    end else begin
      reg_rsp_valid <= accept;
      if (accept) begin
        reg_rsp <= rsp_next;
      end

      if (accept && reg_req.write && staging) begin
        unique case (offset)
          RegRuleSlot:
          rule_slot_q <= RuleBits'(merge(32'(rule_slot_q), reg_req.data, reg_req.strb));
          RegRuleAction: rule_action_q <= 3'(merge(32'(rule_action_q), reg_req.data, reg_req.strb));
          RegRuleMisc: misc_q <= merge(misc_q, reg_req.data, reg_req.strb) & MiscBits;
          RegRuleMiscMask: misc_mask_q <= merge(misc_mask_q, reg_req.data, reg_req.strb) & MiscBits;
          RegRuleSport: range_q[0] <= merge(range_q[0], reg_req.data, reg_req.strb);
          RegRuleDport: range_q[1] <= merge(range_q[1], reg_req.data, reg_req.strb);
          default: begin
            if (offset >= RegRuleSrcBase && offset < RegRuleSrcMask) begin
              src_q[offset[3:2]] <= merge(src_q[offset[3:2]], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleSrcMask && offset < RegRuleDstBase) begin
              src_mask_q[offset[3:2]] <= merge(src_mask_q[offset[3:2]], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleDstBase && offset < RegRuleDstMask) begin
              dst_q[offset[3:2]] <= merge(dst_q[offset[3:2]], reg_req.data, reg_req.strb);
            end else if (offset >= RegRuleDstMask && offset < RegRuleMisc) begin
              dst_mask_q[offset[3:2]] <= merge(dst_mask_q[offset[3:2]], reg_req.data, reg_req.strb);
            end
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Interval memory
  // ==========================================================================

  // Intervals of every generation and field, entry 0 starting at port 0,
  // addressed {generation, field, index}
  logic                              entry_read;
  logic          [EntryAddrBits-1:0] entry_raddr;
  vfw_interval_t                     entry_rdata;
  logic                              entry_write;
  logic          [EntryAddrBits-1:0] entry_waddr;
  vfw_interval_t                     entry_wdata;

  vfw_ram_1r1w #(
      .WIDTH(EntryBits),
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

  // ==========================================================================
  // Sequencer registers
  // ==========================================================================

  // Loop state: table or field, and the index within it
  logic                                                   gen_sel_q;
  logic                                                   field_q;
  logic          [AclIntervalBits:0]                      index_q;
  logic          [AclIntervalBits:0]                      write_index_q;
  vfw_interval_t                                          entry_q;
  logic          [ AclGroupBits-1:0]                      group_q;
  logic                                                   init_q;

  // Rule being added, per field: range, the intervals that hold its lower
  // bound and the port past its upper bound, and the rows split off
  logic          [              1:0][     L4PortBits-1:0] low;
  logic          [              1:0][     L4PortBits-1:0] high;
  logic          [              1:0][       L4PortBits:0] past;
  logic          [              1:0]                      low_found_q;
  logic          [              1:0]                      past_found_q;
  logic          [              1:0][AclIntervalBits-1:0] low_index_q;
  logic          [              1:0][AclIntervalBits-1:0] past_index_q;
  logic          [              1:0][     AclRowBits-1:0] low_row_q;
  logic          [              1:0][     AclRowBits-1:0] past_row_q;
  logic          [              1:0]                      low_needed;
  logic          [              1:0]                      past_needed;
  logic          [              1:0][                1:0] need;
  logic          [              1:0]                      phase_q;
  logic                                                   upper;
  logic          [              1:0][     AclRowBits-1:0] new_row_q;
  logic                                                   low_pending_q;
  logic                                                   past_pending_q;

  for (genvar f = 0; f < 2; f++) begin : g_range
    assign low[f]         = range_q[f][15:0];
    assign high[f]        = range_q[f][31:16];
    assign past[f]        = {1'b0, high[f]} + 17'd1;
    assign low_needed[f]  = (low[f] != '0) && !low_found_q[f];
    assign past_needed[f] = (high[f] != PortTop) && !past_found_q[f];
    assign need[f]        = 2'(low_needed[f]) + 2'(past_needed[f]);
  end

  // Phase 0 splits off the lower bound, 1 the port past the upper bound,
  // and 2 inserts both into the interval memory
  assign upper = phase_q[0];

  // First row an ADD may take in the current field, registered
  logic [      Rows-1:0] row_free;
  logic [AclRowBits-1:0] first_free;
  logic [AclRowBits-1:0] first_free_q;

  assign row_free = ~used_q[shadow][field_q] & (fresh_q ? '1 : ~used_q[live][field_q]);

  always_comb begin
    first_free = '0;
    for (int r = Rows - 1; r >= 0; r--) begin
      if (row_free[r]) begin
        first_free = AclRowBits'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    first_free_q <= first_free;
  end

  // ==========================================================================
  // ACL command
  // ==========================================================================

  logic         cmd_fire;
  logic         cmd_want;
  cmd_t         cmd_next;
  logic         cmd_valid_q;
  cmd_t         cmd_q;

  logic         in_range;
  logic [255:0] group_word;

  assign in_range = (entry_q.start >= low[field_q]) && (entry_q.start <= high[field_q]);

  always_comb begin
    group_word = '0;
    for (int g = 0; g < Groups; g++) begin
      if (32'(group_q) == g && op_q == LOAD_BEGIN_EDIT) begin
        group_word = member_q[live][g*AclGroupRules+:AclGroupRules];
      end
    end
  end

  always_comb begin
    cmd_want            = 1'b1;
    cmd_next            = '0;
    cmd_next.field      = field_q;
    cmd_next.generation = shadow;
    cmd_next.slot       = rule_slot_q;
    unique case (state_q)
      STEP_TABLE_POINTER: begin
        cmd_next.op         = ACL_CMD_POINTER;
        cmd_next.generation = gen_sel_q;
        cmd_next.index      = AclIntervalBits'(index_q);
        cmd_next.row        = entry_q.row;
      end
      STEP_TABLE_BOUNDARY: begin
        cmd_next.op = ACL_CMD_BOUNDARY;
        cmd_next.generation = gen_sel_q;
        cmd_next.index = AclIntervalBits'(index_q - 1'b1);
        cmd_next.boundary   = (index_q <= (AclIntervalBits + 1)'(last_q[gen_sel_q][field_q]))
                            ? entry_q.start : PortTop;
      end
      STEP_GROUP: begin
        cmd_next.op    = ACL_CMD_MEMBER;
        cmd_next.field = 1'b1;
        cmd_next.slot  = RuleBits'(32'(group_q) * AclGroupRules);
        cmd_next.word  = group_word;
      end
      STEP_SCAN_BIT: begin
        cmd_next.op        = ACL_CMD_ROW_BIT;
        cmd_next.row       = entry_q.row;
        cmd_next.bit_value = in_range;
      end
      STEP_SPLIT_COPY: begin
        cmd_next.op         = ACL_CMD_ROW_COPY;
        cmd_next.source_row = upper ? past_row_q[field_q] : low_row_q[field_q];
        cmd_next.row        = new_row_q[upper];
        cmd_next.bit_value  = 1'b1;
      end
      STEP_SPLIT_BIT: begin
        cmd_next.op        = ACL_CMD_ROW_BIT;
        cmd_next.row       = new_row_q[upper];
        cmd_next.bit_value = !upper;
      end
      STEP_COLUMN: begin
        cmd_next.op = ACL_CMD_COLUMN;
        cmd_next.value = ternary(src_q, dst_q, misc_q[3:0], misc_q[15:8], misc_q[19:16]);
        cmd_next.mask = ternary(src_mask_q, dst_mask_q, misc_mask_q[3:0], misc_mask_q[15:8],
                                misc_mask_q[19:16]);
      end
      STEP_ACTION: begin
        cmd_next.op     = ACL_CMD_ACTION;
        cmd_next.action = vfw_action_e'(rule_action_q[1:0]);
        cmd_next.mirror = rule_action_q[2];
      end
      // A single slot: field clear, or the whole group would be written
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
  // Interval memory ports
  // ==========================================================================

  logic [AclIntervalBits-1:0] table_entry;

  // Past the last interval the table repeats the last one
  assign table_entry = (index_q > (AclIntervalBits + 1)'(last_q[gen_sel_q][field_q]))
                     ? last_q[gen_sel_q][field_q] : AclIntervalBits'(index_q);

  always_comb begin
    entry_read  = 1'b0;
    entry_raddr = {shadow, field_q, AclIntervalBits'(index_q)};
    entry_write = 1'b0;
    entry_waddr = {shadow, field_q, AclIntervalBits'(write_index_q)};
    entry_wdata = entry_rdata;
    unique case (state_q)
      STEP_INIT: begin
        entry_write = 1'b1;
        entry_waddr = {index_q[1], index_q[0], AclIntervalBits'(0)};
        entry_wdata = '0;
      end
      STEP_TABLE_READ: begin
        entry_read  = 1'b1;
        entry_raddr = {gen_sel_q, field_q, table_entry};
      end
      STEP_FRESH: begin
        entry_write = 1'b1;
        entry_waddr = {shadow, index_q[0], AclIntervalBits'(0)};
        entry_wdata = '0;
      end
      STEP_COPY_READ: begin
        entry_read  = 1'b1;
        entry_raddr = {live, field_q, AclIntervalBits'(index_q)};
      end
      STEP_COPY_WRITE: begin
        entry_write = 1'b1;
        entry_waddr = {shadow, field_q, AclIntervalBits'(index_q)};
      end
      STEP_SCAN_READ:  entry_read = 1'b1;
      STEP_MERGE_STEP: begin
        if (past_pending_q && past_index_q[field_q] == AclIntervalBits'(index_q)) begin
          entry_write = 1'b1;
          entry_wdata = '{start: past[field_q][15:0], row: new_row_q[1]};
        end else if (!past_pending_q && low_pending_q
                     && low_index_q[field_q] == AclIntervalBits'(index_q)) begin
          entry_write = 1'b1;
          entry_wdata = '{start: low[field_q], row: new_row_q[0]};
        end else if (past_pending_q || low_pending_q) begin
          entry_read = 1'b1;
        end
      end
      STEP_MERGE_MOVE: entry_write = 1'b1;
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic                  finish;
  vfw_load_error_e       finish_result;
  logic            [1:0] settle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= STEP_INIT;
      op_q           <= LOAD_NONE;
      busy_q         <= 1'b1;
      open_q         <= 1'b0;
      fresh_q        <= 1'b0;
      draining_q     <= 1'b0;
      generation_q   <= 1'b0;
      result_q       <= LOAD_OK;
      commits_q      <= '0;
      member_q       <= '0;
      used_q         <= '0;
      last_q         <= '0;
      member_count_q <= '0;
      both_members_q <= '0;
      used_count_q   <= '0;
      both_rows_q    <= '0;
      gen_sel_q      <= 1'b0;
      field_q        <= 1'b0;
      index_q        <= '0;
      write_index_q  <= '0;
      entry_q        <= '0;
      group_q        <= '0;
      init_q         <= 1'b1;
      low_found_q    <= '0;
      past_found_q   <= '0;
      low_index_q    <= '0;
      past_index_q   <= '0;
      low_row_q      <= '0;
      past_row_q     <= '0;
      phase_q        <= '0;
      new_row_q      <= '0;
      low_pending_q  <= 1'b0;
      past_pending_q <= 1'b0;
      settle_q       <= '0;
    end else begin
      if (command_write && refused) begin
        result_q <= refusal;
      end
      if (finish) begin
        busy_q   <= 1'b0;
        result_q <= finish_result;
        state_q  <= STEP_IDLE;
      end

      unique case (state_q)
        STEP_IDLE: begin
          if (start) begin
            busy_q  <= 1'b1;
            op_q    <= start_op;
            field_q <= 1'b0;
            index_q <= '0;
            group_q <= '0;
            unique case (start_op)
              LOAD_BEGIN_FRESH, LOAD_BEGIN_EDIT, LOAD_ABORT: state_q <= STEP_GROUP;
              LOAD_ADD: begin
                low_found_q  <= '0;
                past_found_q <= '0;
                state_q      <= STEP_SCAN_READ;
              end
              LOAD_REMOVE:                                   state_q <= STEP_REMOVE;
              default: begin
                gen_sel_q <= shadow;
                state_q   <= STEP_TABLE_READ;
              end
            endcase
          end
        end

        // One interval on row 0 for every table, before the first search
        STEP_INIT: begin
          index_q <= index_q + 1'b1;
          if (index_q[1:0] == 2'd3) begin
            used_q <= {4{Rows'(1)}};
            used_count_q <= {4{RowCountBits'(1)}};
            both_rows_q <= {2{RowCountBits'(1)}};
            index_q <= '0;
            gen_sel_q <= 1'b0;
            field_q <= 1'b0;
            state_q <= STEP_TABLE_READ;
          end
        end

        // --------------------------------------------------------------------
        // Boundary table and row pointers of one generation and field
        // --------------------------------------------------------------------
        STEP_TABLE_READ: state_q <= STEP_TABLE_LATCH;
        STEP_TABLE_LATCH: begin
          entry_q <= entry_rdata;
          state_q <= STEP_TABLE_POINTER;
        end
        STEP_TABLE_POINTER: begin
          if (cmd_fire) begin
            state_q <= (index_q == '0) ? STEP_TABLE_READ : STEP_TABLE_BOUNDARY;
            if (index_q == '0) begin
              index_q <= 9'd1;
            end
          end
        end
        STEP_TABLE_BOUNDARY: begin
          if (cmd_fire) begin
            index_q <= index_q + 1'b1;
            state_q <= STEP_TABLE_READ;
            if (32'(index_q) == Rows - 1) begin
              index_q <= '0;
              field_q <= !field_q;
              if (field_q) begin
                gen_sel_q <= !gen_sel_q;
              end
              if (field_q && (!init_q || gen_sel_q)) begin
                state_q <= init_q ? STEP_IDLE : STEP_FLIP;
                init_q  <= 1'b0;
                if (init_q) begin
                  busy_q <= 1'b0;
                end
              end
            end
          end
        end

        // --------------------------------------------------------------------
        // Commit and drain
        // --------------------------------------------------------------------
        STEP_FLIP: begin
          generation_q <= shadow;
          open_q       <= 1'b0;
          draining_q   <= 1'b1;
          commits_q    <= commits_q + 1'b1;
          busy_q       <= 1'b0;
          result_q     <= LOAD_OK;
          settle_q     <= '0;
          state_q      <= STEP_DRAIN;
        end
        STEP_DRAIN: begin
          if (settle_q != 2'd3) begin
            settle_q <= settle_q + 2'd1;
          end else if (!generation_busy[shadow]) begin
            state_q <= STEP_WALK;
          end
        end
        STEP_WALK: state_q <= STEP_WALK_WAIT;
        STEP_WALK_WAIT: begin
          if (walk_done) begin
            group_q <= '0;
            state_q <= STEP_GROUP;
          end
        end

        // --------------------------------------------------------------------
        // Shadow membership cleared, or copied from the live generation
        // --------------------------------------------------------------------
        STEP_GROUP: begin
          if (cmd_fire) begin
            group_q <= group_q + 1'b1;
            if (32'(group_q) == Groups - 1) begin
              field_q <= 1'b0;
              index_q <= '0;
              if (op_q == LOAD_BEGIN_EDIT) begin
                member_q[shadow]       <= member_q[live];
                member_count_q[shadow] <= member_count_q[live];
                both_members_q         <= member_count_q[live];
                state_q                <= STEP_COPY_READ;
              end else begin
                member_q[shadow]       <= '0;
                member_count_q[shadow] <= '0;
                both_members_q         <= '0;
                used_q[shadow]         <= '0;
                used_count_q[shadow]   <= '0;
                both_rows_q            <= '0;
                last_q[shadow]         <= '0;
                if (op_q == LOAD_BEGIN_FRESH) begin
                  state_q <= STEP_FRESH;
                end else if (op_q == LOAD_ABORT) begin
                  open_q <= 1'b0;
                end else begin
                  draining_q <= 1'b0;
                  state_q    <= STEP_IDLE;
                end
              end
            end
          end
        end
        STEP_FRESH: begin
          index_q <= index_q + 1'b1;
          if (index_q[0]) begin
            for (int f = 0; f < 2; f++) begin
              used_q[shadow][f]       <= Rows'(1);
              used_count_q[shadow][f] <= RowCountBits'(1);
              both_rows_q[f]          <= RowCountBits'(used_q[live][f][0]);
            end
            open_q  <= 1'b1;
            fresh_q <= 1'b1;
          end
        end
        STEP_COPY_READ: state_q <= STEP_COPY_WRITE;
        STEP_COPY_WRITE: begin
          index_q <= index_q + 1'b1;
          state_q <= STEP_COPY_READ;
          if (index_q == (AclIntervalBits + 1)'(last_q[live][field_q])) begin
            index_q <= '0;
            field_q <= 1'b1;
            if (field_q) begin
              used_q[shadow]       <= used_q[live];
              used_count_q[shadow] <= used_count_q[live];
              both_rows_q          <= used_count_q[live];
              last_q[shadow]       <= last_q[live];
              open_q               <= 1'b1;
              fresh_q              <= 1'b0;
            end
          end
        end

        // --------------------------------------------------------------------
        // ADD: the new column's bit on every interval row, and where its
        // bounds fall
        // --------------------------------------------------------------------
        STEP_SCAN_READ: state_q <= STEP_SCAN_LATCH;
        STEP_SCAN_LATCH: begin
          entry_q <= entry_rdata;
          if ({1'b0, entry_rdata.start} <= {1'b0, low[field_q]}) begin
            low_index_q[field_q] <= AclIntervalBits'(index_q);
            low_row_q[field_q]   <= entry_rdata.row;
            if (entry_rdata.start == low[field_q]) begin
              low_found_q[field_q] <= 1'b1;
            end
          end
          if ({1'b0, entry_rdata.start} <= past[field_q]) begin
            past_index_q[field_q] <= AclIntervalBits'(index_q);
            past_row_q[field_q]   <= entry_rdata.row;
            if ({1'b0, entry_rdata.start} == past[field_q]) begin
              past_found_q[field_q] <= 1'b1;
            end
          end
          state_q <= STEP_SCAN_BIT;
        end
        STEP_SCAN_BIT: begin
          if (cmd_fire) begin
            index_q <= index_q + 1'b1;
            state_q <= STEP_SCAN_READ;
            if (index_q == (AclIntervalBits + 1)'(last_q[shadow][field_q])) begin
              index_q <= '0;
              field_q <= 1'b1;
              if (field_q) begin
                field_q <= 1'b0;
                state_q <= STEP_CHECK;
              end
            end
          end
        end
        STEP_CHECK, STEP_SETTLE: begin
          phase_q <= '0;
          state_q <= STEP_ALLOC;
        end

        // --------------------------------------------------------------------
        // ADD: new intervals split off, one field after the other
        // --------------------------------------------------------------------
        STEP_ALLOC: begin
          if ((phase_q == 2'd0 && low_needed[field_q]) || (phase_q == 2'd1 && past_needed[field_q]))
          begin
            new_row_q[upper] <= first_free_q;
            used_q[shadow][field_q][first_free_q] <= 1'b1;
            used_count_q[shadow][field_q] <= used_count_q[shadow][field_q] + 1'b1;
            if (used_q[live][field_q][first_free_q]) begin
              both_rows_q[field_q] <= both_rows_q[field_q] + 1'b1;
            end
            state_q <= STEP_SPLIT_COPY;
          end else if (phase_q != 2'd2) begin
            phase_q <= phase_q + 2'd1;
          end else begin
            index_q <= (AclIntervalBits + 1)'(last_q[shadow][field_q]);
            write_index_q  <= (AclIntervalBits + 1)'(last_q[shadow][field_q])
                            + (AclIntervalBits + 1)'(need[field_q]);
            low_pending_q <= low_needed[field_q];
            past_pending_q <= past_needed[field_q];
            state_q <= STEP_MERGE_STEP;
          end
        end
        STEP_SPLIT_COPY: begin
          if (cmd_fire) begin
            state_q <= STEP_SPLIT_BIT;
          end
        end
        STEP_SPLIT_BIT: begin
          if (cmd_fire) begin
            phase_q <= phase_q + 2'd1;
            state_q <= STEP_ALLOC;
          end
        end

        // Insertion from the top down, in place. Entries below the lower
        // insertion keep their place, so the loop ends there.
        STEP_MERGE_STEP: begin
          if (entry_write) begin
            write_index_q <= write_index_q - 1'b1;
            if (past_pending_q) begin
              past_pending_q <= 1'b0;
            end else begin
              low_pending_q <= 1'b0;
            end
          end else if (entry_read) begin
            state_q <= STEP_MERGE_MOVE;
          end else begin
            // The free row search needs a cycle to see the next field
            last_q[shadow][field_q] <= last_q[shadow][field_q] + AclIntervalBits'(need[field_q]);
            field_q <= 1'b1;
            state_q <= field_q ? STEP_COLUMN : STEP_SETTLE;
          end
        end
        STEP_MERGE_MOVE: begin
          write_index_q <= write_index_q - 1'b1;
          index_q       <= index_q - 1'b1;
          state_q       <= STEP_MERGE_STEP;
        end

        // --------------------------------------------------------------------
        // ADD: column, action and membership
        // --------------------------------------------------------------------
        STEP_COLUMN: begin
          if (cmd_fire) begin
            state_q <= STEP_ACTION;
          end
        end
        STEP_ACTION: begin
          if (cmd_fire) begin
            state_q <= STEP_MEMBER;
          end
        end
        STEP_MEMBER: begin
          if (cmd_fire) begin
            member_q[shadow][slot_index] <= 1'b1;
            member_count_q[shadow]       <= member_count_q[shadow] + 1'b1;
            state_q                      <= STEP_CLEAR;
          end
        end
        STEP_CLEAR: begin
        end

        STEP_REMOVE: begin
          if (cmd_fire) begin
            member_q[shadow][slot_index] <= 1'b0;
            member_count_q[shadow]       <= member_count_q[shadow] - 1'b1;
            if (member_q[live][slot_index]) begin
              both_members_q <= both_members_q - 1'b1;
            end
          end
        end

        default: begin
        end
      endcase

      // Last line wins: the end of a command returns to idle
      if (finish) begin
        state_q <= STEP_IDLE;
      end
    end
  end

  // ==========================================================================
  // Command ends
  // ==========================================================================

  logic no_boundary;
  logic no_row;

  always_comb begin
    no_boundary = 1'b0;
    no_row      = 1'b0;
    for (int f = 0; f < 2; f++) begin
      if (32'(last_q[shadow][f]) + 32'(need[f]) > MaxBoundaries) begin
        no_boundary = 1'b1;
      end
      if (32'(free_rows[f]) < 32'(need[f])) begin
        no_row = 1'b1;
      end
    end
  end

  always_comb begin
    finish        = 1'b0;
    finish_result = LOAD_OK;
    unique case (state_q)
      STEP_CHECK: begin
        finish        = no_boundary || no_row;
        finish_result = no_boundary ? LOAD_ERR_NO_BOUNDARY : LOAD_ERR_NO_ROW;
      end
      STEP_CLEAR: finish = clear_ready;
      STEP_REMOVE: finish = cmd_fire;
      STEP_FRESH: finish = index_q[0];
      STEP_COPY_WRITE:
      finish = field_q && (index_q == (AclIntervalBits + 1)'(last_q[live][field_q]));
      STEP_GROUP: finish = cmd_fire && (32'(group_q) == Groups - 1) && (op_q == LOAD_ABORT);
      default: finish = 1'b0;
    endcase
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign generation      = generation_q;
  assign walk_start      = state_q == STEP_WALK;
  assign walk_revalidate = revalidate;
  assign clear_valid     = state_q == STEP_CLEAR;
  assign clear_slot      = rule_slot_q;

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

  a_done_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_valid)
  else $error("ACL completion with no command");

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_valid && !reg_ready |=> reg_valid && $stable(
      reg_req
  ))
  else $error("register request dropped or changed before ready");

  a_no_same_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_read && entry_write && entry_raddr == entry_waddr))
  else $error("interval memory read and written at one address");

  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid && !clear_ready |=> clear_valid && $stable(
      clear_slot
  ))
  else $error("counter clear dropped before ready");

  a_add_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == STEP_MEMBER |-> !member_q[0][slot_index] && !member_q[1][slot_index])
  else $error("ADD took a slot of a generation");

  a_walk_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !generation_busy[!generation])
  else $error("commit walk started before the old generation drained");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
