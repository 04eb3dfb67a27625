// ============================================================================
// vfw_flow_ctrl.sv : descriptor intake, dispatch and decisions
// ============================================================================

// Sizes come from the package widths, so the configuration is unused
/* verilator lint_off UNUSEDPARAM */
module vfw_flow_ctrl
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter vfw_cfg_t    CFG             = VfwCfgFull,
    parameter type         desc_t          = vfw_desc_t,
    parameter type         decision_t      = vfw_decision_t,
    parameter type         lookup_result_t = vfw_lookup_decision_t,
    parameter int unsigned QUEUE_DEPTH     = 16
) (
    input logic clk,
    input logic rst_n,

    input logic  [Ports-1:0] desc_valid,
    input desc_t [Ports-1:0] desc,

    input vfw_zone_cfg_t [Zones-1:0] zone_cfg,
    input logic                      fail_open,
    input logic                      table_ready,
    input logic                      generation,

    // Frames for the lookup path, tagged with the generation in force
    output logic          lookup_valid,
    output desc_t         lookup_desc,
    output logic          lookup_generation,
    output vfw_zone_cfg_t lookup_zone,

    // Decisions of the lookup path: tracker refusals and the state stage
    input logic           busy_valid,
    input lookup_result_t busy_result,
    input logic           state_valid,
    input lookup_result_t state_result,

    output logic [1:0] generation_busy,

    // Room for a decision that the lookup path can hold back
    output logic [Ports-1:0] decision_room,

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
  logic          needs_lookup;

  assign zone = zone_cfg[pick.zone];
  assign needs_lookup = zone.mode != ZONE_BYPASS && pick.status == PARSE_OK && table_ready;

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
    end
    verdict.mirror = zone.mirror && verdict.action == ACT_FORWARD;
  end

  // ==========================================================================
  // Lookup path
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else begin
      lookup_valid <= pick_valid && needs_lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      lookup_desc       <= pick;
      lookup_generation <= generation;
      lookup_zone       <= zone;
    end
  end

  // Lookups in flight per generation, from the tag to the decision. At most
  // both windows' frames are in flight, so the count never wraps.
  localparam int unsigned FlightBits = WindowBits + 2;

  logic [1:0][FlightBits-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        flight_q[g] <= flight_q[g]
            + FlightBits'(pick_valid && needs_lookup && generation == 1'(g))
            - FlightBits'(busy_valid && busy_result.tag_generation == 1'(g))
            - FlightBits'(state_valid && state_result.tag_generation == 1'(g));
      end
    end
  end

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      generation_busy[g] = flight_q[g] != '0;
    end
  end

  // ==========================================================================
  // Decision queues
  // ==========================================================================

  // A port gets decisions from intake, from the tracker and from the state
  // stage, up to three in a cycle, and gives one per cycle to its window.
  // Only three kinds cannot wait: the intake verdict, the tracker refusal and
  // the check of a resident hit. Each frame gets at most one of them, 0, 7
  // or 8 cycles after its pick, and a port's picks are at least two cycles
  // apart, so over any span they exceed the drain rate by at most four. Every
  // other state-stage decision is taken only while the queue is at most half
  // full, and at most three of them are on their way, so the queue never
  // holds more than half plus seven.
  localparam int unsigned Sources = 3;
  localparam int unsigned CountBits = $clog2(QUEUE_DEPTH + 1);

  logic [Ports-1:0][CountBits-1:0] queue_count;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      decision_room[p] = 32'(queue_count[p]) < QUEUE_DEPTH / 2;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_queue
    logic      [Sources-1:0] push;
    decision_t [Sources-1:0] push_data;

    assign push[0]      = pick_valid && !needs_lookup && pick.handle.port == 1'(p);
    assign push_data[0] = verdict;
    assign push[1]      = busy_valid && busy_result.decision.handle.port == 1'(p);
    assign push_data[1] = busy_result.decision;
    assign push[2]      = state_valid && state_result.decision.handle.port == 1'(p);
    assign push_data[2] = state_result.decision;

    vfw_lookup_fifo #(
        .DEPTH (QUEUE_DEPTH),
        .WRITES(Sources),
        .data_t(decision_t)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (push),
        .push_data(push_data),
        .pop      (decision_valid[p]),
        .out_valid(decision_valid[p]),
        .out_data (decision[p]),
        .count    (queue_count[p])
    );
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

  initial begin
    assert (QUEUE_DEPTH >= 16)
    else $error("flow_ctrl: decision queues need half their depth plus seven");
  end

  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(flight_q[0]) + 32'(flight_q[1]) <= 2 * (2 ** WindowBits))
  else $error("flow_ctrl: more lookups in flight than handles");
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
