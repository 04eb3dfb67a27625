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

    // Tables written after reset, so a search reads defined rows
    output logic tables_ready,

    // Generation in force, frames of the lookup path and searches and
    // lookups of the ACL still in flight per generation
    output logic       generation,
    input  logic [1:0] generation_busy,
    input  logic [1:0] acl_busy,

    // Commit walk by the sweeper, after the old generation has drained, in
    // the mode of CTRL.revalidate
    input  logic revalidate,
    output logic walk_start,
    output logic walk_revalidate,
    input  logic walk_done,

    // Rule slots of the generation in force, for the walk's retag
    output logic [CFG.rules-1:0] live_members,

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
  localparam int unsigned IndexBits     = AclIntervalBits + 1;
  localparam int unsigned RowCountBits  = AclRowBits + 1;
  localparam int unsigned RangeBits     = 4 * L4PortBits;
  // verilog_format: on


  // ==========================================================================
  // Register window
  // ==========================================================================

  vfw_load_step_e                                         state_q;
  vfw_load_cmd_e                                          op_q;
  logic                                                   busy_q;
  logic                                                   open_q;
  logic                                                   fresh_q;
  logic                                                   draining_q;
  logic                                                   generation_q;
  vfw_load_error_e                                        result_q;
  logic             [             15:0]                   commits_q;
  logic                                                   shadow;
  logic                                                   live;

  logic             [SlotCountBits-1:0]                   free_slots;
  logic             [              1:0][RowCountBits-1:0] free_rows;
  logic             [              1:0]                   slot_member;
  logic                                                   start;
  vfw_load_cmd_e                                          start_op;
  logic                                                   refused;
  vfw_load_error_e                                        refusal;
  logic             [     RuleBits-1:0]                   rule_slot;
  vfw_action_e                                            rule_action;
  logic                                                   rule_mirror;
  vfw_acl_ternary_t                                       rule_value;
  logic             [SlotIndexBits-1:0]                   slot;
  vfw_acl_ternary_t                                       rule_mask;
  logic             [              1:0][  L4PortBits-1:0] rule_low;
  logic             [              1:0][  L4PortBits-1:0] rule_high;

  assign shadow = !generation_q;
  assign live   = generation_q;
  assign slot   = rule_slot[SlotIndexBits-1:0];

  vfw_policy_loader_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_valid    (reg_valid),
      .reg_ready    (reg_ready),
      .reg_req      (reg_req),
      .reg_rsp_valid(reg_rsp_valid),
      .reg_rsp      (reg_rsp),
      .busy         (busy_q),
      .open         (open_q),
      .fresh        (fresh_q),
      .draining     (draining_q),
      .generation   (generation_q),
      .result       (result_q),
      .commits      (commits_q),
      .free_slots   (free_slots),
      .free_rows    (free_rows),
      .slot_member  (slot_member),
      .start        (start),
      .start_op     (start_op),
      .refused      (refused),
      .refusal      (refusal),
      .rule_slot    (rule_slot),
      .rule_action  (rule_action),
      .rule_mirror  (rule_mirror),
      .rule_value   (rule_value),
      .rule_mask    (rule_mask),
      .rule_low     (rule_low),
      .rule_high    (rule_high)
  );

  // ==========================================================================
  // Membership and row use
  // ==========================================================================

  logic                                                 field_q;
  logic [   AclGroupBits-1:0]                           group_q;
  logic [  AclGroupRules-1:0]                           live_group;
  logic [                1:0][1:0][AclIntervalBits-1:0] last;
  logic [     AclRowBits-1:0]                           first_free;
  logic                                                 book_init;
  logic                                                 member_set;
  logic                                                 member_clear;
  logic                                                 shadow_clear;
  logic                                                 shadow_copy_members;
  logic                                                 shadow_copy_rows;
  logic                                                 shadow_fresh;
  logic                                                 row_take;
  logic                                                 row_drop;
  logic [     AclRowBits-1:0]                           book_row;
  logic                                                 last_write;
  logic [AclIntervalBits-1:0]                           last_value;

  vfw_policy_loader_book #(
      .CFG(CFG)
  ) u_book (
      .clk                (clk),
      .rst_n              (rst_n),
      .generation         (generation_q),
      .flip               (state_q == STEP_FLIP),
      .fresh              (fresh_q),
      .fresh_open         (open_q && fresh_q),
      .init               (book_init),
      .member_set         (member_set),
      .member_clear       (member_clear),
      .slot               (slot),
      .shadow_clear       (shadow_clear),
      .shadow_copy_members(shadow_copy_members),
      .shadow_copy_rows   (shadow_copy_rows),
      .shadow_fresh       (shadow_fresh),
      .field              (field_q),
      .row_take           (row_take),
      .row_drop           (row_drop),
      .row                (book_row),
      .last_write         (last_write),
      .last_value         (last_value),
      .slot_member        (slot_member),
      .group              (group_q),
      .live_group         (live_group),
      .last               (last),
      .free_slots         (free_slots),
      .free_rows          (free_rows),
      .first_free         (first_free),
      .live_members       (live_members)
  );

  // ==========================================================================
  // Sequencer registers
  // ==========================================================================

  logic                  gen_sel_q;
  logic                  init_q;
  logic [ IndexBits-1:0] index_q;
  logic [L4PortBits-1:0] entry_start_q;
  logic [AclRowBits-1:0] entry_row_q;

  assign tables_ready = !init_q;

  // ==========================================================================
  // ADD and REMOVE steps
  // ==========================================================================

  vfw_load_step_e                                        edit_step;
  logic                                                  edit_field;
  logic            [      IndexBits-1:0]                 edit_index;
  logic                                                  check_failed;
  vfw_load_error_e                                       check_result;
  logic                                                  upper;
  logic            [     L4PortBits-1:0]                 edit_low;
  logic            [     L4PortBits-1:0]                 edit_high;
  logic            [     AclRowBits-1:0]                 split_source;
  logic            [                1:0][AclRowBits-1:0] new_row;
  logic            [AclIntervalBits-1:0]                 use_index;
  logic                                                  low_pending;
  logic                                                  past_pending;
  logic            [AclIntervalBits-1:0]                 low_index;
  logic            [AclIntervalBits-1:0]                 past_index;
  logic            [     L4PortBits-1:0]                 past_start;
  logic            [AclIntervalBits-1:0]                 write_index;

  // ==========================================================================
  // ACL commands, interval lists and slot ranges
  // ==========================================================================

  logic                                                  cmd_fire;
  logic            [     L4PortBits-1:0]                 entry_start;
  logic            [     AclRowBits-1:0]                 entry_row;
  logic                                                  entry_read;
  logic                                                  entry_write;
  logic                                                  entry_drop;
  logic                                                  insert_upper;
  logic            [      RangeBits-1:0]                 range_rdata;
  logic                                                  range_write;

  vfw_policy_loader_cmd #(
      .cmd_t(cmd_t)
  ) u_cmd (
      .clk             (clk),
      .rst_n           (rst_n),
      .step            (state_q),
      .generation      (generation_q),
      .table_generation(gen_sel_q),
      .field           (field_q),
      .index           (index_q),
      .table_last      (last[gen_sel_q][field_q]),
      .entry_start     (entry_start_q),
      .entry_row       (entry_row_q),
      .group           (group_q),
      .copy_live       (op_q == LOAD_BEGIN_EDIT),
      .live_group      (live_group),
      .slot            (rule_slot),
      .low             (edit_low),
      .high            (edit_high),
      .upper           (upper),
      .split_source    (split_source),
      .split_row       (new_row[upper]),
      .value           (rule_value),
      .mask            (rule_mask),
      .action          (rule_action),
      .mirror          (rule_mirror),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cmd_fire        (cmd_fire)
  );

  vfw_policy_loader_mem #(
      .CFG(CFG)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .step            (state_q),
      .removing        (op_q == LOAD_REMOVE),
      .generation      (generation_q),
      .table_generation(gen_sel_q),
      .field           (field_q),
      .index           (index_q),
      .write_index     (write_index),
      .table_last      (last[gen_sel_q][field_q]),
      .field_last      (last[shadow][field_q]),
      .use_index       (use_index),
      .low_pending     (low_pending),
      .past_pending    (past_pending),
      .low_index       (low_index),
      .past_index      (past_index),
      .low_start       (edit_low),
      .past_start      (past_start),
      .new_row         (new_row),
      .entry_start     (entry_start),
      .entry_row       (entry_row),
      .entry_read      (entry_read),
      .entry_write     (entry_write),
      .entry_drop      (entry_drop),
      .insert_upper    (insert_upper),
      .range_read      (state_q == STEP_RANGE_READ),
      .range_write     (range_write),
      .slot            (slot),
      .range_wdata     ({rule_high[1], rule_low[1], rule_high[0], rule_low[0]}),
      .range_rdata     (range_rdata)
  );

  vfw_policy_loader_edit u_edit (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .rule_low    (rule_low),
      .rule_high   (rule_high),
      .op          (op_q),
      .step        (state_q),
      .field       (field_q),
      .index       (index_q),
      .next_step   (edit_step),
      .next_field  (edit_field),
      .next_index  (edit_index),
      .check_failed(check_failed),
      .check_result(check_result),
      .cmd_fire    (cmd_fire),
      .entry_start (entry_start),
      .entry_row   (entry_row),
      .entry_read  (entry_read),
      .entry_write (entry_write),
      .entry_drop  (entry_drop),
      .insert_upper(insert_upper),
      .range_rdata (range_rdata),
      .shadow_last (last[shadow]),
      .free_rows   (free_rows),
      .first_free  (first_free),
      .row_take    (row_take),
      .last_write  (last_write),
      .last_value  (last_value),
      .upper       (upper),
      .low         (edit_low),
      .high        (edit_high),
      .split_source(split_source),
      .new_row     (new_row),
      .use_index   (use_index),
      .low_pending (low_pending),
      .past_pending(past_pending),
      .low_index   (low_index),
      .past_index  (past_index),
      .past_start  (past_start),
      .write_index (write_index)
  );

  // ==========================================================================
  // Bookkeeping strobes
  // ==========================================================================

  always_comb begin
    book_init = (state_q == STEP_INIT) && (index_q[1:0] == 2'd3);
    member_set = (state_q == STEP_MEMBER) && cmd_fire;
    member_clear = (state_q == STEP_REMOVE) && cmd_fire;
    shadow_clear        = (state_q == STEP_GROUP) && cmd_fire && (32'(group_q) == Groups - 1)
                        && (op_q != LOAD_BEGIN_EDIT);
    shadow_copy_members = (state_q == STEP_GROUP) && cmd_fire && (32'(group_q) == Groups - 1)
                        && (op_q == LOAD_BEGIN_EDIT);
    shadow_copy_rows    = (state_q == STEP_COPY_WRITE) && field_q
                        && (index_q == IndexBits'(last[live][1]));
    shadow_fresh = (state_q == STEP_FRESH) && index_q[0];
    row_drop = entry_drop;
    book_row = row_take ? first_free : entry_row;
    range_write = member_set;
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic            finish;
  vfw_load_error_e finish_result;

  always_comb begin
    finish        = 1'b0;
    finish_result = LOAD_OK;
    unique case (state_q)
      STEP_CHECK: begin
        finish        = check_failed;
        finish_result = check_result;
      end
      STEP_CLEAR:      finish = clear_ready;
      STEP_REMOVE:     finish = cmd_fire;
      STEP_FRESH:      finish = index_q[0];
      STEP_COPY_WRITE: finish = shadow_copy_rows;
      STEP_GROUP:      finish = shadow_clear && (op_q == LOAD_ABORT);
      default:         finish = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= STEP_INIT;
      op_q          <= LOAD_NONE;
      busy_q        <= 1'b1;
      open_q        <= 1'b0;
      fresh_q       <= 1'b0;
      draining_q    <= 1'b0;
      generation_q  <= 1'b0;
      result_q      <= LOAD_OK;
      commits_q     <= '0;
      gen_sel_q     <= 1'b0;
      init_q        <= 1'b1;
      field_q       <= 1'b0;
      group_q       <= '0;
      index_q       <= '0;
      entry_start_q <= '0;
      entry_row_q   <= '0;
    end else begin
      if (refused) begin
        result_q <= refusal;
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
              LOAD_ADD:                                      state_q <= STEP_SCAN_READ;
              LOAD_REMOVE:                                   state_q <= STEP_RANGE_READ;
              default: begin
                gen_sel_q <= shadow;
                state_q   <= STEP_TABLE_READ;
              end
            endcase
          end
        end

        // One interval on row 0 in every table, before the first search
        STEP_INIT: begin
          index_q <= index_q + 1'b1;
          if (index_q[1:0] == 2'd3) begin
            index_q   <= '0;
            gen_sel_q <= 1'b0;
            field_q   <= 1'b0;
            state_q   <= STEP_TABLE_READ;
          end
        end

        // --------------------------------------------------------------------
        // Boundary table and row pointers of one generation and field
        // --------------------------------------------------------------------
        STEP_TABLE_READ: state_q <= STEP_TABLE_LATCH;
        STEP_TABLE_LATCH: begin
          entry_start_q <= entry_start;
          entry_row_q <= entry_row;
          state_q <= STEP_TABLE_POINTER;
        end
        STEP_TABLE_POINTER: begin
          if (cmd_fire) begin
            state_q <= (index_q == '0) ? STEP_TABLE_READ : STEP_TABLE_BOUNDARY;
            if (index_q == '0) begin
              index_q <= IndexBits'(1);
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
                busy_q  <= !init_q;
                init_q  <= 1'b0;
              end
            end
          end
        end

        // --------------------------------------------------------------------
        // Commit, drain and walk
        // --------------------------------------------------------------------
        STEP_FLIP: begin
          generation_q <= shadow;
          open_q       <= 1'b0;
          draining_q   <= 1'b1;
          commits_q    <= commits_q + 1'b1;
          busy_q       <= 1'b0;
          result_q     <= LOAD_OK;
          state_q      <= STEP_DRAIN;
        end
        // A frame picked in the cycle before the flip shows in
        // generation_busy in the first drain cycle, and the ACL reports its
        // own searches and lookups beside it.
        STEP_DRAIN: begin
          if (!generation_busy[shadow] && !acl_busy[shadow]) begin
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
              unique case (op_q)
                LOAD_BEGIN_EDIT:  state_q <= STEP_COPY_READ;
                LOAD_BEGIN_FRESH: state_q <= STEP_FRESH;
                LOAD_ABORT:       open_q <= 1'b0;
                default: begin
                  draining_q <= 1'b0;
                  state_q    <= STEP_IDLE;
                end
              endcase
            end
          end
        end
        STEP_FRESH: begin
          index_q <= index_q + 1'b1;
          if (index_q[0]) begin
            open_q  <= 1'b1;
            fresh_q <= 1'b1;
          end
        end
        STEP_COPY_READ: state_q <= STEP_COPY_WRITE;
        STEP_COPY_WRITE: begin
          index_q <= index_q + 1'b1;
          state_q <= STEP_COPY_READ;
          if (index_q == IndexBits'(last[live][field_q])) begin
            index_q <= '0;
            field_q <= 1'b1;
            if (field_q) begin
              open_q  <= 1'b1;
              fresh_q <= 1'b0;
            end
          end
        end

        // ADD and REMOVE
        default: begin
          state_q <= edit_step;
          field_q <= edit_field;
          index_q <= edit_index;
          if (state_q == STEP_SCAN_LATCH) begin
            entry_start_q <= entry_start;
            entry_row_q   <= entry_row;
          end
        end
      endcase

      if (finish) begin
        busy_q   <= 1'b0;
        result_q <= finish_result;
        state_q  <= STEP_IDLE;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign generation      = generation_q;
  assign walk_start      = state_q == STEP_WALK;
  assign walk_revalidate = revalidate;
  assign clear_valid     = state_q == STEP_CLEAR;
  assign clear_slot      = rule_slot;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_done_with_command :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done |-> cmd_valid)
  else $error("ACL completion with no command");

  a_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_valid && !clear_ready |=> clear_valid && $stable(
      clear_slot
  ))
  else $error("counter clear dropped before ready");

  a_walk_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> !generation_busy[!generation] && !acl_busy[!generation])
  else $error("commit walk started before the old generation drained");

  // From the end of the drain to the next flip the shadow generation's
  // slots and tables are rewritten, and nothing may search or look it up.
  // After reset the tables of both are written while the lookup path waits
  // for tables_ready, and generation 0 is in force.
  logic rewrite_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_q <= 1'b1;
    end else if (state_q == STEP_FLIP) begin
      rewrite_q <= 1'b0;
    end else if (walk_start) begin
      rewrite_q <= 1'b1;
    end
  end

  a_shadow_unused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewrite_q |-> !generation_busy[shadow] && !acl_busy[shadow])
  else $error("frame, search or lookup of the generation under rewrite");

  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == STEP_IDLE)
  else $error("command started while the sequencer was not idle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
