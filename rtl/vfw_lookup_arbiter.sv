// ============================================================================
// vfw_lookup_arbiter.sv : state stage operation select
// ============================================================================

// Sizes follow the package widths, so the configuration is unused
/* verilator lint_off UNUSEDPARAM */
module vfw_lookup_arbiter
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  vfw_cfg_t    CFG       = VfwCfgDefault,
    parameter  type         op_t      = vfw_state_req_t,
    localparam int unsigned EntryBits = TrackerBits
) (
    input logic clk,
    input logic rst_n,

    input logic                           check_valid,
    input logic           [EntryBits-1:0] check_entry,
    input vfw_handle_t                    check_handle,
    input vfw_frame_rec_t                 check_rec,

    input  logic       apply_valid,
    input  vfw_apply_t apply_head,
    output logic       apply_take,

    input  logic                        pop_valid,
    input  logic        [EntryBits-1:0] pop_entry,
    input  vfw_handle_t                 pop_handle,
    input  logic                        pop_dropped,
    input  logic                        pop_doomed,
    input  vfw_reason_e                 pop_reason,
    input  logic                        pop_first_upper,
    input  logic                        pop_first_generation,
    input  logic                        pop_rule_valid,
    input  logic        [ RuleBits-1:0] pop_rule,
    output logic                        pop_take,

    input  logic         resolve_valid,
    input  vfw_resolve_t resolve,
    output logic         resolve_open_take,

    input logic          inserted_valid,
    input vfw_inserted_t inserted,

    input logic            acl_valid,
    input vfw_acl_result_t acl,
    input logic            insert_room,

    input  logic                     writeback_valid,
    input  logic [    EntryBits-1:0] writeback_entry,
    input  logic [     BankBits-1:0] writeback_bank,
    input  logic [BucketRowBits-1:0] writeback_row,
    input  logic [      WayBits-1:0] writeback_way,
    output logic                     writeback_take,
    input  logic                     op_room,
    input  logic                     flushing,

    // Sweeper order to an attached entry
    input logic                 attach_valid,
    input logic [EntryBits-1:0] attach_entry,

    // Room in each port's decision queue for a decision that can wait
    input logic [Ports-1:0] decision_room,

    // Misses that go to the ACL without a stage cycle
    output logic                          open_valid,
    output logic          [EntryBits-1:0] open_entry,
    output vfw_acl_wait_t                 open_wait,

    output logic pick_valid,
    output op_t  pick
);

  // ==========================================================================
  // Order
  // ==========================================================================

  // A resident hit is taken the cycle it is matched, so the lookup stream
  // never waits. Updates and waiting frames follow, each bounded by the frame
  // rate. Bucket results, insert answers, ACL answers and write-backs share
  // the cycles left in turn, so that a flood of new flows cannot hold back
  // the frames waiting behind them or the release of idle entries.


  // A bucket miss that a plain SYN or a non-TCP frame can open needs no step
  // yet: the ACL answer's operation computes the first state. Taking it here
  // keeps a flood of new flows to two stage cycles per flow.
  logic resolve_open;

  assign resolve_open = resolve_valid && !resolve.hit && resolve.may_open && !flushing;
  assign open_valid = resolve_open;
  assign resolve_open_take = resolve_open;
  assign open_entry = resolve.entry;
  assign open_wait = '{
          handle: resolve.handle,
          has_entry: 1'b1,
          existing: 1'b0,
          entry: resolve.entry
      };

  localparam int unsigned Lows = 4;
  localparam int unsigned LowResolve = 0;
  localparam int unsigned LowInserted = 1;
  localparam int unsigned LowAcl = 2;
  localparam int unsigned LowWriteback = 3;

  logic [Lows-1:0] low_request;
  logic [Lows-1:0] low_grant;
  logic [     1:0] low_next_q;
  logic            low_open;
  logic            pop_ready;

  assign low_open = !check_valid && !apply_valid && !pop_ready && !attach_valid;
  assign pop_ready = pop_valid && decision_room[pop_handle.port];
  assign low_request = {
    writeback_valid && op_room,
    acl_valid && insert_room && decision_room[acl.handle.port],
    inserted_valid && decision_room[inserted.handle.port],
    resolve_valid && !resolve_open && decision_room[resolve.handle.port]
  };


  // Round robin from the one after the last grant. Each queue head travels
  // with its operation, so a queue can be granted again in the next cycle.
  always_comb begin
    low_grant = '0;
    for (int k = Lows - 1; k >= 0; k--) begin
      logic [1:0] candidate;
      candidate = low_next_q + 2'(k);
      if (low_open && low_request[candidate]) begin
        low_grant = '0;
        low_grant[candidate] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_next_q <= '0;
    end else begin
      for (int k = 0; k < Lows; k++) begin
        if (low_grant[k]) low_next_q <= 2'(k + 1);
      end
    end
  end

  always_comb begin
    pick           = '0;
    pick_valid     = 1'b1;
    apply_take     = 1'b0;

    pop_take       = 1'b0;
    writeback_take = 1'b0;
    if (check_valid) begin
      pick.kind      = OP_CHECK;
      pick.entry     = check_entry;
      pick.has_entry = 1'b1;
      pick.handle    = check_handle;
      pick.rec       = check_rec;
    end else if (apply_valid) begin
      apply_take       = 1'b1;
      pick.kind        = OP_APPLY;
      pick.entry       = apply_head.entry;
      pick.has_entry   = 1'b1;
      pick.handle      = apply_head.handle;
      pick.apply_error = apply_head.error;
      pick.apply_noop  = apply_head.noop;
    end else if (pop_ready) begin
      pop_take                  = 1'b1;
      pick.kind                 = OP_POP;
      pick.entry                = pop_entry;
      pick.has_entry            = 1'b1;
      pick.handle               = pop_handle;
      pick.pop_dropped          = pop_dropped;
      pick.pop_doomed           = pop_doomed;
      pick.pop_reason           = pop_reason;
      pick.pop_first_upper      = pop_first_upper;
      pick.pop_first_generation = pop_first_generation;
      pick.pop_rule_valid       = pop_rule_valid;
      pick.pop_rule             = pop_rule;
    end else if (attach_valid) begin
      pick.kind      = OP_ATTACH;
      pick.entry     = attach_entry;
      pick.has_entry = 1'b1;
    end else if (low_grant[LowResolve]) begin
      pick.kind      = OP_RESOLVE;
      pick.entry     = resolve.entry;
      pick.has_entry = 1'b1;
      pick.handle    = resolve.handle;
      pick.resolve   = resolve;
    end else if (low_grant[LowInserted]) begin
      pick.kind      = OP_INSERTED;
      pick.entry     = inserted.entry;
      pick.has_entry = 1'b1;
      pick.handle    = inserted.handle;
      pick.inserted  = inserted;
    end else if (low_grant[LowAcl]) begin
      pick.kind      = OP_ACL;
      pick.entry     = acl.entry;
      pick.has_entry = acl.has_entry;
      pick.handle    = acl.handle;
      pick.acl       = acl;
    end else if (low_grant[LowWriteback]) begin
      writeback_take = 1'b1;
      pick.kind      = OP_WRITEBACK;
      pick.entry     = writeback_entry;
      pick.has_entry = 1'b1;
      pick.bank      = writeback_bank;
      pick.row       = writeback_row;
      pick.way       = writeback_way;
    end else begin
      pick_valid = 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_check_taken :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> pick_valid
      && pick.kind == OP_CHECK)
  else $error("arbiter: resident hit not taken in its cycle");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {apply_take, pop_take, writeback_take}
  ) <= 1)
  else $error("arbiter: two operations taken in one cycle");

  a_open_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid |-> !(pick_valid && pick.kind == OP_RESOLVE))
  else $error("arbiter: bucket result both sent to the ACL and taken by the stage");
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
