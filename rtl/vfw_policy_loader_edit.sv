// ============================================================================
// vfw_policy_loader_edit.sv : ADD and REMOVE steps of the loader
// ============================================================================

module vfw_policy_loader_edit
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    localparam int unsigned IndexBits    = AclIntervalBits + 1,
    localparam int unsigned RowCountBits = AclRowBits + 1,
    localparam int unsigned RangeBits    = 4 * L4PortBits
) (
    input logic clk,
    input logic rst_n,

    // Command start, with the range of an ADD
    input logic                                start,
    input logic          [1:0][L4PortBits-1:0] rule_low,
    input logic          [1:0][L4PortBits-1:0] rule_high,
    input vfw_load_cmd_e                       op,

    // Sequencer position and the next one for the steps of this unit
    input  vfw_load_step_e                  step,
    input  logic                            field,
    input  logic            [IndexBits-1:0] index,
    output vfw_load_step_e                  next_step,
    output logic                            next_field,
    output logic            [IndexBits-1:0] next_index,
    output logic                            check_failed,
    output vfw_load_error_e                 check_result,

    input logic                  cmd_fire,
    input logic [L4PortBits-1:0] entry_start,
    input logic [AclRowBits-1:0] entry_row,
    input logic                  entry_read,
    input logic                  entry_write,
    input logic                  entry_drop,
    input logic                  insert_upper,
    input logic [ RangeBits-1:0] range_rdata,

    // Interval row use of the shadow generation
    input  logic [                1:0][AclIntervalBits-1:0] shadow_last,
    input  logic [                1:0][   RowCountBits-1:0] free_rows,
    input  logic [     AclRowBits-1:0]                      first_free,
    output logic                                            row_take,
    output logic                                            last_write,
    output logic [AclIntervalBits-1:0]                      last_value,

    // Bounds of the current field, for the ACL commands and interval lists
    output logic                                       upper,
    output logic [     L4PortBits-1:0]                 low,
    output logic [     L4PortBits-1:0]                 high,
    output logic [     AclRowBits-1:0]                 split_source,
    output logic [                1:0][AclRowBits-1:0] new_row,
    output logic [AclIntervalBits-1:0]                 use_index,
    output logic                                       low_pending,
    output logic                                       past_pending,
    output logic [AclIntervalBits-1:0]                 low_index,
    output logic [AclIntervalBits-1:0]                 past_index,
    output logic [     L4PortBits-1:0]                 past_start,
    output logic [AclIntervalBits-1:0]                 write_index
);

  localparam int unsigned MaxBoundaries = AclPortRows - 1;
  localparam logic [L4PortBits-1:0] PortTop = '1;

  // ==========================================================================
  // Bounds of the rule
  // ==========================================================================

  // Range of the rule being added or removed, and per field the intervals
  // that start at or hold its lower bound and the port past its upper bound
  logic [                1:0][     L4PortBits-1:0] low_q;
  logic [                1:0][     L4PortBits-1:0] high_q;
  logic [                1:0][       L4PortBits:0] past;
  logic [                1:0]                      low_bound;
  logic [                1:0]                      past_bound;
  logic [                1:0]                      low_found_q;
  logic [                1:0]                      past_found_q;
  logic [                1:0][AclIntervalBits-1:0] low_index_q;
  logic [                1:0][AclIntervalBits-1:0] past_index_q;
  logic [                1:0][     AclRowBits-1:0] low_row_q;
  logic [                1:0][     AclRowBits-1:0] past_row_q;
  logic [                1:0][                1:0] need;
  logic [                1:0][     AclRowBits-1:0] new_row_q;
  logic [      IndexBits-1:0]                      write_index_q;
  logic                                            low_pending_q;
  logic                                            past_pending_q;
  logic [                1:0]                      phase_q;
  logic                                            settle_q;
  logic                                            phase_bound;
  logic                                            phase_found;
  logic [AclIntervalBits-1:0]                      phase_index;
  logic [      IndexBits-1:0]                      field_last;

  for (genvar f = 0; f < 2; f++) begin : g_range
    assign past[f] = {1'b0, high_q[f]} + 17'd1;
    assign low_bound[f] = low_q[f] != '0;
    assign past_bound[f] = high_q[f] != PortTop;
    assign need[f] = 2'(low_bound[f] && !low_found_q[f]) + 2'(past_bound[f] && !past_found_q[f]);
  end

  // ADD takes phase 0 for the lower bound and 1 for the port past the upper
  // bound. REMOVE takes them the other way round, so that deleting the upper
  // entry leaves the lower one in place.
  assign upper        = (op == LOAD_REMOVE) ? !phase_q[0] : phase_q[0];
  assign phase_bound  = upper ? past_bound[field] : low_bound[field];
  assign phase_found  = upper ? past_found_q[field] : low_found_q[field];
  assign phase_index  = upper ? past_index_q[field] : low_index_q[field];
  assign field_last   = IndexBits'(shadow_last[field]);

  assign low          = low_q[field];
  assign high         = high_q[field];
  assign split_source = upper ? past_row_q[field] : low_row_q[field];
  assign new_row      = new_row_q;
  assign use_index    = phase_index;
  assign low_pending  = low_pending_q;
  assign past_pending = past_pending_q;
  assign low_index    = low_index_q[field];
  assign past_index   = past_index_q[field];
  assign past_start   = past[field][L4PortBits-1:0];
  assign write_index  = AclIntervalBits'(write_index_q);

  // ==========================================================================
  // Room check and row use
  // ==========================================================================

  logic no_boundary;
  logic no_row;

  always_comb begin
    no_boundary = 1'b0;
    no_row      = 1'b0;
    for (int f = 0; f < 2; f++) begin
      if (32'(shadow_last[f]) + 32'(need[f]) > MaxBoundaries) begin
        no_boundary = 1'b1;
      end
      if (32'(free_rows[f]) < 32'(need[f])) begin
        no_row = 1'b1;
      end
    end
  end

  assign check_failed = (op == LOAD_ADD) && (no_boundary || no_row);
  assign check_result = no_boundary ? LOAD_ERR_NO_BOUNDARY : LOAD_ERR_NO_ROW;

  always_comb begin
    row_take = (step == STEP_ALLOC) && phase_bound && !phase_found && (op == LOAD_ADD)
             && !phase_q[1];
    last_write = 1'b0;
    last_value = shadow_last[field];
    if (step == STEP_MERGE_STEP && !entry_write && !entry_read) begin
      last_write = 1'b1;
      last_value = shadow_last[field] + AclIntervalBits'(need[field]);
    end
    if (step == STEP_SHIFT_READ && !entry_read) begin
      last_write = 1'b1;
      last_value = shadow_last[field] - 1'b1;
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  always_comb begin
    next_step  = step;
    next_field = field;
    next_index = index;
    unique case (step)
      STEP_RANGE_READ:  next_step = STEP_RANGE_LATCH;
      STEP_RANGE_LATCH: next_step = STEP_SCAN_READ;
      STEP_SCAN_READ:   next_step = STEP_SCAN_LATCH;
      STEP_SCAN_LATCH, STEP_SCAN_BIT: begin
        if (step == STEP_SCAN_LATCH && op == LOAD_ADD) begin
          next_step = STEP_SCAN_BIT;
        end else if (step == STEP_SCAN_LATCH || cmd_fire) begin
          next_index = index + 1'b1;
          next_step  = STEP_SCAN_READ;
          if (index == field_last) begin
            next_index = '0;
            next_field = !field;
            if (field) begin
              next_step = STEP_CHECK;
            end
          end
        end
      end
      // The free row search lags a change of field by two cycles
      STEP_CHECK, STEP_SETTLE: begin
        if (settle_q) begin
          next_step = STEP_ALLOC;
        end
      end

      // ADD: new intervals split off, and uses of existing boundaries.
      // REMOVE: uses dropped, and boundaries no rule uses deleted.
      STEP_ALLOC: begin
        if (phase_q[1]) begin
          if (op == LOAD_ADD) begin
            next_index = field_last;
            next_step  = STEP_MERGE_STEP;
          end else begin
            next_field = 1'b1;
            next_step  = field ? STEP_REMOVE : STEP_SETTLE;
          end
        end else if (row_take) begin
          next_step = STEP_SPLIT_COPY;
        end else if (phase_bound) begin
          next_step = STEP_USE_READ;
        end
      end
      STEP_SPLIT_COPY: begin
        if (cmd_fire) begin
          next_step = STEP_SPLIT_BIT;
        end
      end
      STEP_SPLIT_BIT: begin
        if (cmd_fire) begin
          next_step = STEP_ALLOC;
        end
      end
      STEP_USE_READ: next_step = STEP_USE_WRITE;
      // A deleted entry moves to the next phase when its shift ends
      STEP_USE_WRITE: begin
        next_step = STEP_ALLOC;
        if (entry_drop) begin
          next_index = IndexBits'(phase_index);
          next_step  = STEP_SHIFT_READ;
        end
      end

      // Insertion from the top down, in place. Entries below the lower
      // insertion keep their place, so the loop ends there.
      STEP_MERGE_STEP: begin
        if (!entry_write && entry_read) begin
          next_step = STEP_MERGE_MOVE;
        end else if (!entry_write) begin
          next_field = 1'b1;
          next_step  = field ? STEP_COLUMN : STEP_SETTLE;
        end
      end
      STEP_MERGE_MOVE: begin
        next_index = index - 1'b1;
        next_step  = STEP_MERGE_STEP;
      end

      // Deletion from the entry up, each entry moved down by one
      STEP_SHIFT_READ: next_step = entry_read ? STEP_SHIFT_WRITE : STEP_ALLOC;
      STEP_SHIFT_WRITE: begin
        next_index = index + 1'b1;
        next_step  = STEP_SHIFT_READ;
      end

      // ADD: column, action and membership
      STEP_COLUMN: begin
        if (cmd_fire) begin
          next_step = STEP_ACTION;
        end
      end
      STEP_ACTION: begin
        if (cmd_fire) begin
          next_step = STEP_MEMBER;
        end
      end
      STEP_MEMBER: begin
        if (cmd_fire) begin
          next_step = STEP_CLEAR;
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_q          <= '0;
      high_q         <= '0;
      low_found_q    <= '0;
      past_found_q   <= '0;
      low_index_q    <= '0;
      past_index_q   <= '0;
      low_row_q      <= '0;
      past_row_q     <= '0;
      new_row_q      <= '0;
      write_index_q  <= '0;
      low_pending_q  <= 1'b0;
      past_pending_q <= 1'b0;
      phase_q        <= '0;
      settle_q       <= 1'b0;
    end else begin
      if (start) begin
        low_q        <= rule_low;
        high_q       <= rule_high;
        low_found_q  <= '0;
        past_found_q <= '0;
        settle_q     <= 1'b0;
      end

      unique case (step)
        STEP_RANGE_LATCH: {high_q[1], low_q[1], high_q[0], low_q[0]} <= range_rdata;
        STEP_SCAN_LATCH: begin
          if ({1'b0, entry_start} <= {1'b0, low_q[field]}) begin
            low_index_q[field] <= AclIntervalBits'(index);
            low_row_q[field]   <= entry_row;
            low_found_q[field] <= entry_start == low_q[field];
          end
          if ({1'b0, entry_start} <= past[field]) begin
            past_index_q[field] <= AclIntervalBits'(index);
            past_row_q[field]   <= entry_row;
            past_found_q[field] <= {1'b0, entry_start} == past[field];
          end
        end
        STEP_CHECK, STEP_SETTLE: begin
          settle_q <= !settle_q;
          phase_q  <= '0;
        end
        STEP_ALLOC: begin
          if (phase_q[1]) begin
            if (op == LOAD_ADD) begin
              write_index_q  <= field_last + IndexBits'(need[field]);
              low_pending_q  <= low_bound[field] && !low_found_q[field];
              past_pending_q <= past_bound[field] && !past_found_q[field];
            end
          end else if (!phase_bound) begin
            phase_q <= phase_q + 2'd1;
          end else if (row_take) begin
            new_row_q[upper] <= first_free;
          end
        end
        STEP_SPLIT_BIT: begin
          if (cmd_fire) begin
            phase_q <= phase_q + 2'd1;
          end
        end
        STEP_USE_WRITE: begin
          if (!entry_drop) begin
            phase_q <= phase_q + 2'd1;
          end
        end
        STEP_MERGE_STEP: begin
          if (entry_write) begin
            write_index_q <= write_index_q - 1'b1;
            if (insert_upper) begin
              past_pending_q <= 1'b0;
            end else begin
              low_pending_q <= 1'b0;
            end
          end
        end
        STEP_MERGE_MOVE:  write_index_q <= write_index_q - 1'b1;
        STEP_SHIFT_READ: begin
          if (!entry_read) begin
            phase_q <= phase_q + 2'd1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_removed_bounds_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      step == STEP_USE_READ && op == LOAD_REMOVE |-> phase_found)
  else $error("REMOVE found no interval starting at a bound of its rule");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
