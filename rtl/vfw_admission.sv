// ============================================================================
// vfw_admission.sv : zone token buckets and random refusal
// ============================================================================

module vfw_admission
  import vfw_pkg::*;
  import vfw_sweep_pkg::*;
#(
    parameter  vfw_cfg_t    CFG           = VfwCfgDefault,
    parameter  type         req_t         = vfw_admit_req_t,
    parameter  type         rsp_t         = vfw_admit_rsp_t,
    localparam int unsigned OccupancyBits = $clog2(CFG.buckets * Ways) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                             tick,
    input logic          [        Zones-1:0][TokenBits-1:0] token_rate,
    input logic          [        Zones-1:0][TokenBits-1:0] token_burst,
    input vfw_overflow_e                                    overflow,
    input logic          [             15:0]                random_threshold,
    input logic          [OccupancyBits-1:0]                occupancy,

    input  logic req_valid,
    input  req_t req,
    output logic rsp_valid,
    output rsp_t rsp
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Capacity = CFG.buckets * Ways;
  localparam int unsigned SpanBits = 16;
  localparam int unsigned HalfSpanBits = SpanBits / 2;
  localparam int unsigned ProductBits = LfsrBits + HalfSpanBits;
  localparam int unsigned CutBits = SpanBits + 1;

  // ==========================================================================
  // Token buckets
  // ==========================================================================

  logic [Zones-1:0][TokenBits-1:0] tokens_q;
  logic [Zones-1:0]                available_q;
  logic [Zones-1:0]                take;
  logic                            token_ok;

  assign token_ok = available_q[req.zone];

  always_comb begin
    for (int z = 0; z < Zones; z++) begin
      take[z] = req_valid && token_ok && (req.zone == ZoneBits'(z));
    end
  end

  // A tick refills after the take of its own cycle, capped at the burst. The
  // answer of the next cycle is registered with the count, so that a request
  // sees only a one-bit select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q    <= '1;
      available_q <= '1;
    end else begin
      // Both outcomes are worked out from the registers, and the take, which
      // comes late from the state stage, only selects one of them
      for (int z = 0; z < Zones; z++) begin
        logic [TokenBits-1:0] next[2];
        for (int t = 0; t < 2; t++) begin
          logic [TokenBits-1:0] left;
          logic [  TokenBits:0] filled;
          left   = tokens_q[z] - TokenBits'(t);
          filled = {1'b0, left} + {1'b0, token_rate[z]};
          if (tick) begin
            next[t] = (filled > {1'b0, token_burst[z]}) ? token_burst[z] : filled[TokenBits-1:0];
          end else begin
            next[t] = left;
          end
        end
        tokens_q[z]    <= take[z] ? next[1] : next[0];
        available_q[z] <= (take[z] ? next[1] != '0 : next[0] != '0) && (token_rate[z] != '0);
      end
    end
  end

  // ==========================================================================
  // Random draw
  // ==========================================================================

  // Sixteen LFSR steps a cycle, so that each cycle's draw is a fresh word
  function automatic logic [LfsrBits-1:0] lfsr_advance(input logic [LfsrBits-1:0] state);
    logic [LfsrBits-1:0] next;
    next = state;
    for (int s = 0; s < LfsrBits; s++) begin
      next = {next[LfsrBits-2:0], next[15] ^ next[13] ^ next[12] ^ next[10]};
    end
    return next;
  endfunction

  logic [   LfsrBits-1:0] lfsr_q;
  logic [   SpanBits-1:0] span_q;
  logic [   SpanBits-1:0] threshold_q;
  logic [ProductBits-1:0] product_low_q;
  logic [ProductBits-1:0] product_high_q;
  logic [   SpanBits-1:0] base_q;
  logic [    CutBits-1:0] cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LfsrSeed;
    end else begin
      lfsr_q <= lfsr_advance(lfsr_q);
    end
  end

  // The cut point T + r * (C - T) / 2^16 is worked out two cycles ahead of
  // its use, as two half-width products, so that no stage holds a full
  // multiply. A flow is refused when the occupancy lies above the cut.
  // verilog_format: off
  always_ff @(posedge clk) begin
    threshold_q    <= random_threshold;
    span_q         <= (32'(random_threshold) < Capacity) ? SpanBits'(Capacity - 32'(random_threshold)) : '0;
    product_low_q  <= ProductBits'(lfsr_q * span_q[HalfSpanBits-1:0]);
    product_high_q <= ProductBits'(lfsr_q * span_q[SpanBits-1:HalfSpanBits]);
    base_q         <= threshold_q;
    cut_q          <= {1'b0, base_q}
                      + CutBits'((product_high_q + (product_low_q >> HalfSpanBits)) >> HalfSpanBits);
  end
  // verilog_format: on

  // ==========================================================================
  // Answer
  // ==========================================================================

  logic random_refused_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      random_refused_q <= 1'b0;
    end else begin
      random_refused_q <= (overflow == OVERFLOW_RANDOM) && (CutBits'(occupancy) > cut_q);
    end
  end

  always_comb begin
    rsp_valid = req_valid;
    rsp.tag   = req.tag;
    if (!token_ok) begin
      rsp.result = ADMIT_TOKEN;
    end else if (random_refused_q) begin
      rsp.result = ADMIT_RANDOM;
    end else begin
      rsp.result = ADMIT_OK;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_lfsr_live :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_q != '0)
  else $error("random draw register stuck at zero");

  a_known_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(req.zone))
  else $error("admission request with an unknown zone");

  for (genvar z = 0; z < Zones; z++) begin : g_zone_check
    a_no_take_empty :
    assert property (@(posedge clk) disable iff (!rst_n) take[z] |-> tokens_q[z] != '0)
    else $error("token taken from the empty bucket of zone %0d", z);
  end

`endif

endmodule
