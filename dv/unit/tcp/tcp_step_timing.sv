// ============================================================================
// tcp_step_timing.sv : TCP step between registers, for timing only
// ============================================================================

// The state register feeds the step and takes its next state back, as the
// forwarded state stage will. A load port stands in for the table read.
module tcp_step_timing
  import vfw_pkg::*;
  import vfw_tcp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           seg_valid,
    input vfw_tcp_prep_t  seg,
    input logic           load,
    input vfw_tcp_state_t load_state,

    output logic           accept,
    output logic           reopen,
    output vfw_tcp_state_t state
);

  logic           seg_valid_q;
  vfw_tcp_prep_t  seg_q;
  logic           step_accept;
  logic           step_reopen;
  vfw_tcp_state_t step_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= seg_valid;
    end
  end

  always_ff @(posedge clk) begin
    seg_q <= seg;
  end

  vfw_tcp_step u_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .seg_valid(seg_valid_q),
      .seg      (seg_q),
      .state    (state),
      .accept   (step_accept),
      .reopen   (step_reopen),
      .next     (step_next)
  );

  always_ff @(posedge clk) begin
    if (load) begin
      state <= load_state;
    end else if (seg_valid_q) begin
      state <= step_next;
    end
    accept <= seg_valid_q && step_accept;
    reopen <= seg_valid_q && step_reopen;
  end

endmodule
