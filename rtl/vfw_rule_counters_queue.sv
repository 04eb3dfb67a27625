// ============================================================================
// vfw_rule_counters_queue.sv : backlog of one port's rule counter updates
// ============================================================================

module vfw_rule_counters_queue #(
    parameter  int unsigned WIDTH     = 24,
    parameter  int unsigned DEPTH     = 64,
    localparam int unsigned PtrBits   = $clog2(DEPTH),
    localparam int unsigned CountBits = $clog2(DEPTH + 2)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_entry,

    output logic             head_valid,
    output logic [WIDTH-1:0] head_entry,
    input  logic             pop,

    output logic [CountBits-1:0] count
);

  // ==========================================================================
  // Pointers and head
  // ==========================================================================

  // The oldest entry sits in the head, either as the RAM's held read data or
  // in a register when it was pushed into an empty queue. The RAM holds the
  // rest, so a read never meets a write of the same row.
  logic [  PtrBits-1:0] write_ptr_q;
  logic [  PtrBits-1:0] read_ptr_q;
  logic [CountBits-1:0] stored_q;
  logic                 head_valid_q;
  logic                 head_in_ram_q;
  logic [    WIDTH-1:0] head_reg_q;
  logic [    WIDTH-1:0] ram_rdata;

  logic                 refill;
  logic                 from_ram;
  logic                 to_head;
  logic                 to_ram;

  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PtrBits'(1);
  endfunction

  assign refill   = !head_valid_q || pop;
  assign from_ram = refill && (stored_q != '0);
  assign to_head  = push && refill && (stored_q == '0);
  assign to_ram   = push && !to_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      head_valid_q  <= 1'b0;
      head_in_ram_q <= 1'b0;
    end else begin
      if (to_ram) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (from_ram) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      stored_q <= stored_q + CountBits'(to_ram) - CountBits'(from_ram);
      if (refill) begin
        head_valid_q  <= from_ram || to_head;
        head_in_ram_q <= from_ram;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (to_head) begin
      head_reg_q <= push_entry;
    end
  end

  vfw_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(1'b1)
  ) u_ram (
      .clk  (clk),
      .read (from_ram),
      .raddr(read_ptr_q),
      .rdata(ram_rdata),
      .write(to_ram),
      .waddr(write_ptr_q),
      .wdata(push_entry)
  );

  assign head_valid = head_valid_q;
  assign head_entry = head_in_ram_q ? ram_rdata : head_reg_q;
  assign count      = stored_q + CountBits'(head_valid_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset only to disable themselves.
  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) to_ram |-> (32'(stored_q) < DEPTH))
  else $error("rule counter queue overflow, an update is lost");

  a_pop_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid_q)
  else $error("rule counter queue popped while empty");

  a_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid_q |-> (stored_q == '0))
  else $error("rule counter queue holds entries behind an empty head");

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("rule counter queue strobe unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
