// ============================================================================
// vfw_sweeper_events.sv : sweeper and flush delete events
// ============================================================================

module vfw_sweeper_events
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
  import vfw_lookup_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter type event_t = vfw_event_t
) (
    input logic clk,
    input logic rst_n,

    // Slot under way and its answered write or delete
    input logic        [1:0][SlotBits-1:0] slot_ways,
    input logic                            write_done,
    input logic                            write_delete,
    input vfw_delete_e                     write_reason,

    // Order to an attached entry
    input logic attach_valid,
    input logic attach_ready,
    input logic attach_doomed,

    // Connections a flush removes
    input logic [1:0][SlotBits-1:0] flush_ways,
    input logic                     flush_valid,

    output logic   event_valid,
    output event_t event_out
);

  // Slot under way
  vfw_slot_t      slot;
  vfw_slot_high_t high;
  vfw_key_t       key;

  assign slot = vfw_slot_t'(slot_ways[0]);
  assign high = vfw_slot_high_t'(slot_ways[1]);
  assign key  = slot_key(slot, high);

  // An attached entry deletes its slot itself. Its event is sent here, with
  // the key as the walk read it, once the order has doomed the entry.
  logic attach_doom;

  assign attach_doom = attach_valid && attach_ready && attach_doomed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= (write_done && write_delete) || attach_doom || flush_valid;
    end
  end

  // The flush walk runs while the sweeper is quiet, so it borrows the event
  // register
  vfw_slot_t      flush_slot;
  vfw_slot_high_t flush_high;
  vfw_key_t       flush_key;

  assign flush_slot = vfw_slot_t'(flush_ways[0]);
  assign flush_high = vfw_slot_high_t'(flush_ways[1]);
  assign flush_key  = slot_key(flush_slot, flush_high);

  always_ff @(posedge clk) begin
    if (flush_valid) begin
      event_out            <= '0;
      event_out.kind       <= EVENT_DELETE;
      event_out.detail     <= 4'(DELETE_FLUSH);
      event_out.zone       <= flush_slot.zone;
      event_out.protocol   <= flush_slot.protocol;
      event_out.ipv6       <= flush_slot.ipv6;
      event_out.port       <= 1'b0;
      event_out.rule       <= flush_slot.rule;
      event_out.generation <= flush_slot.generation;
      event_out.lower_addr <= flush_key.lower_addr;
      event_out.upper_addr <= flush_key.upper_addr;
      event_out.lower_port <= flush_key.lower_port;
      event_out.upper_port <= flush_key.upper_port;
    end else if (write_done || attach_doom) begin
      event_out            <= '0;
      event_out.kind       <= EVENT_DELETE;
      event_out.detail     <= 4'(attach_doom ? DELETE_REVALIDATE : write_reason);
      event_out.zone       <= slot.zone;
      event_out.protocol   <= slot.protocol;
      event_out.ipv6       <= slot.ipv6;
      event_out.port       <= 1'b0;
      event_out.rule       <= slot.rule;
      event_out.generation <= slot.generation;
      event_out.lower_addr <= key.lower_addr;
      event_out.upper_addr <= key.upper_addr;
      event_out.lower_port <= key.lower_port;
      event_out.upper_port <= key.upper_port;
    end
  end

  // Key fields that the slot already gives
  logic unused_fields;

  assign unused_fields = ^{key.zone, key.protocol, key.ipv6, flush_key.zone, flush_key.protocol,
                           flush_key.ipv6};

endmodule
