// ============================================================================
// vfw_lookup_fifo.sv : small flop FIFO with several write ports
// ============================================================================

module vfw_lookup_fifo #(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned WRITES    = 1,
    parameter  type         data_t    = logic,
    parameter  bit          OUT_REG   = 1'b0,
    parameter  bit          BYPASS    = 1'b0,
    localparam int unsigned IndexBits = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CountBits = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  [WRITES-1:0] push,
    input data_t [WRITES-1:0] push_data,

    input  logic  pop,
    output logic  out_valid,
    output data_t out_data,

    output logic [CountBits-1:0] count
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Writes of one cycle land in port order behind the tail
  data_t                 mem_q   [DEPTH];
  logic  [IndexBits-1:0] head_q;
  logic  [IndexBits-1:0] tail_q;
  logic  [CountBits-1:0] count_q;

  function automatic logic [IndexBits-1:0] advance(input logic [IndexBits-1:0] index,
                                                   input logic [IndexBits:0] steps);
    logic [IndexBits:0] next;
    next = (IndexBits + 1)'(index) + steps;
    if (32'(next) >= DEPTH) begin
      next = next - (IndexBits + 1)'(DEPTH);
    end
    return IndexBits'(next);
  endfunction

  // An empty queue with BYPASS hands its first push out in the same cycle,
  // and that push is stored only if it is not taken
  logic  [WRITES-1:0] first;
  logic  [WRITES-1:0] store;
  logic               pop_stored;
  data_t              first_data;

  always_comb begin
    logic earlier_push;
    earlier_push = 1'b0;
    first_data   = push_data[0];
    for (int w = 0; w < WRITES; w++) begin
      first[w] = push[w] && !earlier_push;
      earlier_push |= push[w];
    end
    for (int w = WRITES - 1; w >= 0; w--) begin
      if (first[w]) first_data = push_data[w];
    end
    store      = push;
    pop_stored = pop;
    if (BYPASS && count_q == '0) begin
      pop_stored = 1'b0;
      if (pop) store = push & ~first;
    end
  end

  logic [   WRITES-1:0][IndexBits-1:0] slot;
  logic [CountBits-1:0]                pushes;

  always_comb begin
    int unsigned earlier;
    earlier = 0;
    for (int w = 0; w < WRITES; w++) begin
      slot[w] = advance(tail_q, (IndexBits + 1)'(earlier));
      earlier += 32'(store[w]);
    end
    pushes = CountBits'(earlier);
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (store[w]) begin
        mem_q[slot[w]] <= push_data[w];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      tail_q  <= advance(tail_q, (IndexBits + 1)'(pushes));
      head_q  <= advance(head_q, (IndexBits + 1)'(pop_stored));
      count_q <= count_q + pushes - CountBits'(pop_stored);
    end
  end

  assign count = count_q;

  // Head data from flops, loaded with the entry that becomes the head, so
  // that the read mux sits before the register
  data_t head_data;

  if (OUT_REG) begin : g_out_reg
    logic  [IndexBits-1:0] next_head;
    data_t                 next_out;
    data_t                 out_q;

    always_comb begin
      next_head = advance(head_q, (IndexBits + 1)'(pop_stored));
      next_out  = mem_q[next_head];
      for (int w = 0; w < WRITES; w++) begin
        if (store[w] && slot[w] == next_head) begin
          next_out = push_data[w];
        end
      end
    end

    always_ff @(posedge clk) begin
      out_q <= next_out;
    end

    assign head_data = out_q;
  end else begin : g_out_mem
    assign head_data = mem_q[head_q];
  end

  if (BYPASS) begin : g_bypass
    assign out_valid = count_q != '0 || push != '0;
    assign out_data  = (count_q != '0) ? head_data : first_data;
  end else begin : g_stored
    // The first push is only handed out by a bypass
    logic unused_first;

    assign out_valid    = count_q != '0;
    assign out_data     = head_data;
    assign unused_first = ^first_data;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) + 32'(pushes) - 32'(pop_stored) <= DEPTH)
  else $error("fifo: overflow");

  initial begin
    assert (WRITES >= 1 && WRITES <= DEPTH)
    else $error("fifo: more write ports than entries");
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_valid)
  else $error("fifo: pop of an empty queue");
`endif

endmodule
