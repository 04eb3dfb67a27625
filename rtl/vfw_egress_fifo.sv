// ============================================================================
// vfw_egress_fifo.sv : small first-in first-out queue in flops
// ============================================================================

module vfw_egress_fifo #(
    parameter  int unsigned DEPTH     = 4,
    parameter  type         item_t    = logic                           [7:0],
    parameter  bit          SHIFT     = 1'b0,
    localparam int unsigned IndexBits = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic  push,
    input  item_t push_item,
    output logic  full,

    input  logic  pop,
    output item_t pop_item,
    output logic  empty
);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [IndexBits:0] count_t;

  item_t  items_q [DEPTH];
  count_t count_q;

  assign full  = count_q == count_t'(DEPTH);
  assign empty = count_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + count_t'(push) - count_t'(pop);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (SHIFT) begin : g_shift

    // The head always sits in entry 0, so the output comes straight from
    // flops. Meant for a few entries only.
    always_ff @(posedge clk) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push && (count_t'(i) == count_q - count_t'(pop))) begin
          items_q[i] <= push_item;
        end else if (pop && (i + 1 < DEPTH)) begin
          items_q[i] <= items_q[(i+1)%DEPTH];
        end
      end
    end

    assign pop_item = items_q[0];

  end else begin : g_ring

    index_t write_q;
    index_t read_q;

    function automatic index_t next(input index_t index);
      return (index == index_t'(DEPTH - 1)) ? '0 : index + 1'b1;
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= '0;
        read_q  <= '0;
      end else begin
        if (push) begin
          write_q <= next(write_q);
        end
        if (pop) begin
          read_q <= next(read_q);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        items_q[write_q] <= push_item;
      end
    end

    assign pop_item = items_q[read_q];

  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= count_t'(DEPTH));

`endif

endmodule
