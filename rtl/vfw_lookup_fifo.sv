// ============================================================================
// vfw_lookup_fifo.sv : small flop FIFO with several write ports
// ============================================================================

module vfw_lookup_fifo #(
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned WRITES    = 1,
    parameter  type         data_t    = logic,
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

  logic [   WRITES-1:0][IndexBits-1:0] slot;
  logic [CountBits-1:0]                pushes;

  always_comb begin
    int unsigned earlier;
    earlier = 0;
    for (int w = 0; w < WRITES; w++) begin
      slot[w] = advance(tail_q, (IndexBits + 1)'(earlier));
      earlier += 32'(push[w]);
    end
    pushes = CountBits'(earlier);
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITES; w++) begin
      if (push[w]) begin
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
      head_q  <= advance(head_q, (IndexBits + 1)'(pop));
      count_q <= count_q + pushes - CountBits'(pop);
    end
  end

  assign out_valid = count_q != '0;
  assign out_data  = mem_q[head_q];
  assign count     = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count_q) + 32'(pushes) - 32'(pop) <= DEPTH)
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
