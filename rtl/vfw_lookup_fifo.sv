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

  logic  [CountBits-1:0] count_q;

  // An empty queue with BYPASS hands its first push out in the same cycle,
  // and that push is stored only if it is not taken
  logic  [   WRITES-1:0] first;
  logic  [   WRITES-1:0] store;
  logic                  pop_stored;
  data_t                 first_data;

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

  // The pop arrives late in the cycle, so every sum is formed without it
  // and the pop only selects. A pop that takes a bypassed push stores one
  // push fewer, which leaves the count as a stored pop would.
  logic [CountBits-1:0] pushes;
  logic [CountBits-1:0] pushes_all;
  logic [CountBits-1:0] count_kept;
  logic [CountBits-1:0] count_popped;

  assign pushes_all      = CountBits'($countones(push));
  assign pushes          = CountBits'($countones(store));
  assign count_kept      = count_q + pushes_all;
  assign count_popped    = count_kept - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= pop ? count_popped : count_kept;
    end
  end

  assign count = count_q;

  function automatic logic [IndexBits-1:0] advance(
      input logic [IndexBits-1:0] index, input logic [IndexBits:0] steps, input int unsigned size);
    logic [IndexBits:0] next;
    next = (IndexBits + 1)'(index) + steps;
    if (32'(next) >= size) begin
      next = next - (IndexBits + 1)'(size);
    end
    return IndexBits'(next);
  endfunction

  data_t head_data;

  if (!OUT_REG) begin : g_ring
    // Writes of one cycle land in port order behind the tail
    data_t                                mem_q  [DEPTH];
    logic  [IndexBits-1:0]                head_q;
    logic  [IndexBits-1:0]                tail_q;
    logic  [   WRITES-1:0][IndexBits-1:0] slot;

    always_comb begin
      int unsigned earlier;
      earlier = 0;
      for (int w = 0; w < WRITES; w++) begin
        slot[w] = advance(tail_q, (IndexBits + 1)'(earlier), DEPTH);
        earlier += 32'(store[w]);
      end
    end

    always_ff @(posedge clk) begin
      for (int w = 0; w < WRITES; w++) begin
        if (store[w]) begin
          mem_q[slot[w]] <= push_data[w];
        end
      end
    end

    logic [CountBits-1:0] pushes_bypassed;
    logic [IndexBits-1:0] tail_kept;
    logic [IndexBits-1:0] tail_bypassed;
    logic [IndexBits-1:0] head_next;

    assign pushes_bypassed = (BYPASS && count_q == '0) ? pushes_all - CountBits'(push != '0)
                                                        : pushes_all;
    assign tail_kept     = advance(tail_q, (IndexBits + 1)'(pushes_all), DEPTH);
    assign tail_bypassed = advance(tail_q, (IndexBits + 1)'(pushes_bypassed), DEPTH);
    assign head_next     = advance(head_q, (IndexBits + 1)'(1), DEPTH);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q <= '0;
        tail_q <= '0;
      end else begin
        tail_q <= pop ? tail_bypassed : tail_kept;
        if (pop_stored) head_q <= head_next;
      end
    end

    assign head_data = mem_q[head_q];
  end else begin : g_out_reg
    // The head and the entry behind it sit in flops, and the rest in a ring
    // of DEPTH - 2 entries. A pop only selects between words that are ready
    // early in the cycle, so no pointer arithmetic lies between the pop and
    // the output registers. A push goes to the ring whenever two entries are
    // stored, since a ring slot that the count leaves free is never read.
    localparam int unsigned Rest = DEPTH - 2;
    localparam int unsigned RestBits = (Rest > 1) ? $clog2(Rest) : 1;

    data_t                rest_q      [Rest];
    logic  [RestBits-1:0] rest_head_q;
    logic  [RestBits-1:0] rest_tail_q;
    logic                 rest_push;
    logic                 rest_pop;
    data_t                out_q;
    data_t                second_q;
    data_t                out_keep;
    data_t                out_next;
    data_t                second_keep;
    data_t                second_next;

    function automatic logic [RestBits-1:0] step(input logic [RestBits-1:0] index);
      return (32'(index) == Rest - 1) ? '0 : index + 1'b1;
    endfunction

    assign out_keep    = (count_q == CountBits'(0)) ? push_data[0] : out_q;
    assign out_next    = (count_q == CountBits'(1)) ? push_data[0] : second_q;
    assign second_keep = (count_q == CountBits'(1)) ? push_data[0] : second_q;
    assign second_next = (count_q == CountBits'(2)) ? push_data[0] : rest_q[rest_head_q];
    assign rest_push   = push[0] && (pop ? 32'(count_q) >= 3 : 32'(count_q) >= 2);
    assign rest_pop    = pop && 32'(count_q) >= 3;

    always_ff @(posedge clk) begin
      out_q    <= pop ? out_next : out_keep;
      second_q <= pop ? second_next : second_keep;
      if (push[0] && 32'(count_q) >= 2) begin
        rest_q[rest_tail_q] <= push_data[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rest_head_q <= '0;
        rest_tail_q <= '0;
      end else begin
        if (rest_push) rest_tail_q <= step(rest_tail_q);
        if (rest_pop) rest_head_q <= step(rest_head_q);
      end
    end

    assign head_data = out_q;

`ifndef SYNTHESIS
    initial begin
      assert (WRITES == 1 && DEPTH >= 3)
      else $error("fifo: output registers need one write port and three entries");
    end
`endif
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

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> count_q == $past(count_q + pushes - CountBits'(pop_stored)))
  else $error("fifo: count out of step with the stored pushes and pops");

  initial begin
    assert (WRITES >= 1 && WRITES <= DEPTH)
    else $error("fifo: more write ports than entries");
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> out_valid)
  else $error("fifo: pop of an empty queue");
`endif

endmodule
