// ============================================================================
// vfw_flow_ctrl.sv : descriptor intake, dispatch and decisions
// ============================================================================

// The key fields of the descriptor, the no-match action and the sizes feed
// the lookup path, which this build does not instantiate yet.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module vfw_flow_ctrl
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG        = VfwCfgFull,
    parameter type      desc_t     = vfw_desc_t,
    parameter type      decision_t = vfw_decision_t
) (
    input logic clk,
    input logic rst_n,

    input logic  [Ports-1:0] desc_valid,
    input desc_t [Ports-1:0] desc,

    input vfw_zone_cfg_t [Zones-1:0] zone_cfg,
    input logic                      fail_open,
    input logic                      table_ready,
    input logic                      generation,

    output logic      [Ports-1:0] decision_valid,
    output decision_t [Ports-1:0] decision
);

  // ==========================================================================
  // Intake
  // ==========================================================================

  // A parser delivers at most one descriptor every other cycle, so one held
  // descriptor per port is enough to join both ports at one per cycle.
  logic  [Ports-1:0] held_valid_q;
  desc_t [Ports-1:0] held_q;
  logic              last_port_q;

  logic  [Ports-1:0] offer_valid;
  desc_t [Ports-1:0] offer;
  logic              pick_valid;
  logic              pick_port;
  desc_t             pick;

  for (genvar p = 0; p < Ports; p++) begin : g_offer
    assign offer_valid[p] = held_valid_q[p] || desc_valid[p];
    assign offer[p]       = held_valid_q[p] ? held_q[p] : desc[p];
  end

  // Round robin, with a held descriptor ahead of a new one
  always_comb begin
    pick_valid = |offer_valid;
    if (held_valid_q[0] != held_valid_q[1]) begin
      pick_port = held_valid_q[1];
    end else if (offer_valid[0] && offer_valid[1]) begin
      pick_port = !last_port_q;
    end else begin
      pick_port = offer_valid[1];
    end
    pick = offer[pick_port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
      last_port_q  <= 1'b1;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        held_valid_q[p] <= offer_valid[p] && (!pick_valid || pick_port != 1'(p));
      end
      if (pick_valid) begin
        last_port_q <= pick_port;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (!held_valid_q[p] && desc_valid[p]) begin
        held_q[p] <= desc[p];
      end
    end
  end

  // ==========================================================================
  // Decisions that need no lookup
  // ==========================================================================

  vfw_zone_cfg_t zone;
  decision_t     verdict;

  assign zone = zone_cfg[pick.zone];

  always_comb begin
    verdict            = '0;
    verdict.handle     = pick.handle;
    verdict.zone       = pick.zone;
    verdict.generation = generation;
    verdict.action     = ACT_FORWARD;
    verdict.reason     = DROP_NONE;

    if (zone.mode == ZONE_BYPASS) begin
      verdict.source = SRC_BYPASS;
    end else if (pick.status == PARSE_NON_IP) begin
      verdict.source = SRC_NON_IP;
      verdict.action = zone.non_ip_action;
      if (zone.non_ip_action == ACT_DROP) begin
        verdict.reason = DROP_NON_IP;
      end
    end else if (pick.status == PARSE_MALFORMED) begin
      verdict.source = SRC_FAIL_MODE;
      verdict.action = ACT_DROP;
      verdict.reason = DROP_MALFORMED;
    end else if (pick.status == PARSE_TOO_DEEP) begin
      verdict.source = SRC_FAIL_MODE;
      if (!fail_open) begin
        verdict.action = ACT_DROP;
        verdict.reason = DROP_TOO_DEEP;
      end
    end else if (!table_ready) begin
      verdict.source = SRC_FAIL_MODE;
      if (!fail_open) begin
        verdict.action = ACT_DROP;
        verdict.reason = DROP_NOT_READY;
      end
    end else begin
      // The lookup path is not instantiated, so the table never reports
      // ready and this branch is unreachable until it is.
      verdict.source = SRC_FAIL_MODE;
      verdict.action = ACT_DROP;
      verdict.reason = DROP_NOT_READY;
    end

    verdict.mirror = zone.mirror && verdict.action == ACT_FORWARD;
  end

  // ==========================================================================
  // Output
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_valid <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        decision_valid[p] <= pick_valid && pick.handle.port == 1'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      if (pick_valid && pick.handle.port == 1'(p)) begin
        decision[p] <= verdict;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A new descriptor never lands on a port that still holds one
  for (genvar p = 0; p < Ports; p++) begin : g_assert
    a_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n) held_valid_q[p] |-> !desc_valid[p]);

    a_port_tag :
    assert property (
      @(posedge clk) disable iff (!rst_n) desc_valid[p] |-> desc[p].handle.port == 1'(p)
    );
  end

  a_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n) !(decision_valid[0] && decision_valid[1]));
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
