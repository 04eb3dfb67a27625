// ============================================================================
// vfw_sweeper_events.sv : sweeper and flush delete events
// ============================================================================

module vfw_sweeper_events
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter type event_t      = vfw_event_t,
    parameter type attach_rsp_t = vfw_attach_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Slots under way in the aging and walk stages, and their answered
    // writes or deletes
    input logic        [1:0][SlotBits-1:0] age_slot_ways,
    input logic                            age_write_done,
    input logic                            age_write_delete,
    input vfw_delete_e                     age_write_reason,
    input logic        [1:0][SlotBits-1:0] walk_slot_ways,
    input logic                            walk_write_done,
    input logic                            walk_write_delete,
    input vfw_delete_e                     walk_write_reason,

    // Order to an attached entry and its answer
    input logic        attach_valid,
    input logic        attach_ready,
    input attach_rsp_t attach_rsp,

    // Connections a flush removes
    input logic [1:0][SlotBits-1:0] flush_ways,
    input logic                     flush_valid,

    output logic   event_valid,
    output event_t event_out
);

  // ==========================================================================
  // Event records
  // ==========================================================================

  // The zone, protocol and family of the key come from the slot itself
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic event_t delete_event(input logic [1:0][SlotBits-1:0] ways,
                                          input vfw_delete_e reason);
    vfw_slot_t      slot;
    vfw_slot_high_t high;
    vfw_key_t       key;
    event_t         record;
    slot              = vfw_slot_t'(ways[0]);
    high              = vfw_slot_high_t'(ways[1]);
    key               = slot_key(slot, high);
    record            = '0;
    record.kind       = EVENT_DELETE;
    record.detail     = 4'(reason);
    record.zone       = slot.zone;
    record.protocol   = slot.protocol;
    record.ipv6       = slot.ipv6;
    record.port       = 1'b0;
    record.rule       = slot.rule;
    record.generation = slot.generation;
    record.lower_addr = key.lower_addr;
    record.upper_addr = key.upper_addr;
    record.lower_port = key.lower_port;
    record.upper_port = key.upper_port;
    return record;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sources
  // ==========================================================================

  // An attached entry deletes its slot itself. Its event is sent here once
  // the order has doomed the entry, with the key as the walk read it. The
  // copy can be newer than that read, so the rule and generation come from
  // the answer.
  logic        age_delete;
  logic        attach_doom;
  logic        walk_delete;
  vfw_delete_e walk_reason;
  event_t      walk_event;

  assign age_delete  = age_write_done && age_write_delete;
  assign attach_doom = attach_valid && attach_ready && attach_rsp.doomed;
  assign walk_delete = (walk_write_done && walk_write_delete) || attach_doom;
  assign walk_reason = walk_write_done ? walk_write_reason : DELETE_REVALIDATE;

  always_comb begin
    walk_event = delete_event(walk_slot_ways, walk_reason);
    if (attach_doom) begin
      walk_event.rule       = attach_rsp.rule;
      walk_event.generation = attach_rsp.generation;
    end
  end

  // A walk delete in the cycle of an aging delete is sent one cycle later.
  // Neither stage deletes in two cycles running, and no sweeper delete
  // meets a flush event, so one held record suffices.
  logic   held_q;
  event_t held_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= age_delete && walk_delete && !flush_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (age_delete && walk_delete) begin
      held_event_q <= walk_event;
    end
  end

  // ==========================================================================
  // Event register
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= flush_valid || age_delete || held_q || walk_delete;
    end
  end

  // The flush walk runs while the sweeper is quiet, so it borrows the event
  // register
  always_ff @(posedge clk) begin
    if (flush_valid) begin
      event_out <= delete_event(flush_ways, DELETE_FLUSH);
    end else if (age_delete) begin
      event_out <= delete_event(age_slot_ways, age_write_reason);
    end else if (held_q) begin
      event_out <= held_event_q;
    end else if (walk_delete) begin
      event_out <= walk_event;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_held_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_q |-> !flush_valid && !age_delete && !walk_delete)
  else $error("sweeper event held behind a second one");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_valid |-> !age_delete && !walk_delete)
  else $error("flush event beside a sweeper delete");

  a_one_table_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(age_write_done && walk_write_done))
  else $error("two sweeper table answers in one cycle");

  a_walk_one_delete :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_write_done && attach_doom))
  else $error("walk table answer beside an attach doom");

  // An attach doom's record carries the doomed copy's rule and generation,
  // in the next cycle, or one later behind an aging delete
  a_attach_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_doom && !age_delete |=> event_valid && event_out.rule == $past(attach_rsp.rule)
      && event_out.generation == $past(attach_rsp.generation)
      && event_out.detail == 4'(DELETE_REVALIDATE))
  else $error("attach doom record differs from the answer");

  a_attach_record_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      attach_doom && age_delete |=> ##1 event_valid
      && event_out.rule == $past(attach_rsp.rule, 2)
      && event_out.generation == $past(attach_rsp.generation, 2)
      && event_out.detail == 4'(DELETE_REVALIDATE))
  else $error("held attach doom record differs from the answer");

`endif

endmodule
