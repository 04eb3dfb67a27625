// ============================================================================
// vfw_lookup_read.sv : bucket reads of new entries and way compare
// ============================================================================

module vfw_lookup_read
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  type         read_t      = vfw_read_t,
    parameter  type         resolve_t   = vfw_resolve_t,
    parameter  type         bank_req_t  = vfw_bank_req_t,
    parameter  type         bank_rsp_t  = vfw_bank_rsp_t,
    parameter  int unsigned READ_DEPTH  = 4,
    parameter  int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned Halves      = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic  push,
    input  read_t push_read,
    output logic  room,

    // Connection table lookup ports
    output logic      [Halves-1:0] lookup_valid,
    input  logic      [Halves-1:0] lookup_ready,
    output bank_req_t [Halves-1:0] lookup_req,
    input  logic      [Halves-1:0] lookup_rsp_valid,
    input  bank_rsp_t [Halves-1:0] lookup_rsp,

    // Compared buckets
    output logic     resolve_valid,
    output resolve_t resolve,
    input  logic     resolve_take
);

  localparam int unsigned ReadCountBits = $clog2(READ_DEPTH + 1);
  localparam int unsigned QueueCountBits = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned InFlight = 3;

  // ==========================================================================
  // Read queue
  // ==========================================================================

  logic                       head_valid;
  read_t                      head;
  logic                       issue;
  logic  [ ReadCountBits-1:0] read_count;
  logic  [QueueCountBits-1:0] queue_count;
  logic  [      InFlight-1:0] flight_q;
  logic                       queue_room;

  vfw_lookup_fifo #(
      .DEPTH  (READ_DEPTH),
      .WRITES (1),
      .data_t (read_t),
      .OUT_REG(1'b1)
  ) u_reads (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_read),
      .pop      (issue),
      .out_valid(head_valid),
      .out_data (head),
      .count    (read_count)
  );

  assign room = 32'(read_count) < READ_DEPTH;

  // Both buckets are read in one cycle so their answers return together.
  // Valid is raised only with both readies, so a request never waits at the
  // table.
  assign queue_room = 32'(queue_count) + 32'($countones(flight_q)) < QUEUE_DEPTH;
  assign issue = head_valid && (&lookup_ready) && queue_room;

  always_comb begin
    for (int h = 0; h < Halves; h++) begin
      lookup_valid[h]   = issue;
      lookup_req[h]     = '0;
      lookup_req[h].op  = BANK_READ;
      lookup_req[h].tag = BankTagBits'(head.entry);
    end
    lookup_req[0].bank = head.bank1;
    lookup_req[0].row  = head.row1;
    lookup_req[1].bank = head.bank2;
    lookup_req[1].row  = head.row2;
  end

  // Key and handle follow the read through the table latency
  read_t sent_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[InFlight-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    sent_q[0] <= head;
    sent_q[1] <= sent_q[0];
  end

  // ==========================================================================
  // Compare all eight ways
  // ==========================================================================

  read_t                   current;
  logic                    hit;
  logic                    hit_half;
  logic      [WayBits-1:0] hit_way;
  vfw_slot_t               hit_slot;

  assign current = sent_q[1];

  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    hit      = 1'b0;
    hit_half = 1'b0;
    hit_way  = '0;
    hit_slot = '0;
    for (int h = Halves - 1; h >= 0; h--) begin
      for (int w = Ways - 1; w >= 0; w--) begin
        vfw_slot_t      slot;
        vfw_slot_high_t high;
        logic           match;
        slot = vfw_slot_t'(lookup_rsp[h].ways[w]);
        high = vfw_slot_high_t'(lookup_rsp[h].ways[w|1]);
        match = slot.valid && !slot.second_half
            && slot.ipv6 == current.key.ipv6
            && slot.zone == current.key.zone && slot.protocol == current.key.protocol
            && slot.lower_addr == current.key.lower_addr[31:0]
            && slot.upper_addr == current.key.upper_addr[31:0]
            && slot.lower_port == current.key.lower_port
            && slot.upper_port == current.key.upper_port;
        if (current.key.ipv6) begin
          match &= (w % 2 == 0) && high.valid && high.second_half
              && high.lower_high == current.key.lower_addr[AddrBits-1:32]
              && high.upper_high == current.key.upper_addr[AddrBits-1:32];
        end
        if (match) begin
          hit      = 1'b1;
          hit_half = 1'(h);
          hit_way  = WayBits'(w);
          hit_slot = slot;
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Result queue
  // ==========================================================================

  logic     result_valid_q;
  resolve_t result_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= lookup_rsp_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    result_q.entry  <= current.entry;
    result_q.handle   <= current.handle;
    result_q.may_open <= current.may_open;
    result_q.hit    <= hit;
    result_q.bank   <= lookup_rsp[hit_half].bank;
    result_q.row    <= lookup_rsp[hit_half].row;
    result_q.way    <= hit_way;
    result_q.slot   <= hit_slot;
  end

  vfw_lookup_fifo #(
      .DEPTH  (QUEUE_DEPTH),
      .WRITES (1),
      .data_t (resolve_t),
      .OUT_REG(1'b1),
      .BYPASS (1'b1)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (result_valid_q),
      .push_data(result_q),
      .pop      (resolve_take),
      .out_valid(resolve_valid),
      .out_data (resolve),
      .count    (queue_count)
  );

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // Buckets are named by the answers, and the second way's spare bits and
  // leading flags past valid and second_half are not compared.
  logic unused_fields;

  assign unused_fields = ^{current.bank1, current.row1, current.bank2, current.row2};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_halves_together :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid[0] == lookup_rsp_valid[1])
  else $error("read: bucket answers of one entry came apart");

  a_answer_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid[0] |-> lookup_rsp[0].tag == BankTagBits'(current.entry)
      && lookup_rsp[1].tag == BankTagBits'(current.entry))
  else $error("read: bucket answer for another entry");

  a_answer_timing :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid[0] == flight_q[1])
  else $error("read: bucket answer off the fixed latency");

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_take |-> resolve_valid)
  else $error("read: result taken from an empty queue");
`endif

endmodule
