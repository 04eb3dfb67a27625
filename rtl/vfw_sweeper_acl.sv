// ============================================================================
// vfw_sweeper_acl.sv : sweeper share of the ACL and its port search
// ============================================================================

module vfw_sweeper_acl
  import vfw_pkg::*;
  import vfw_acl_pkg::*;
#(
    parameter  type         acl_req_t   = vfw_acl_req_t,
    parameter  type         acl_rsp_t   = vfw_acl_rsp_t,
    parameter  type         search_t    = vfw_acl_search_t,
    parameter  int unsigned SHARE       = 64,
    localparam int unsigned ShareBits   = $clog2(SHARE),
    localparam int unsigned SweepTagBit = AclStoreTagBits
) (
    input logic clk,
    input logic rst_n,

    // Revalidating lookups of the sweeper, one at a time
    input  logic     sweep_valid,
    output logic     sweep_ready,
    input  acl_req_t sweep_req,
    output logic     sweep_rsp_valid,
    output acl_rsp_t sweep_rsp,

    // Lookups of the lookup path
    input  logic     path_valid,
    output logic     path_ready,
    input  acl_req_t path_req,
    output logic     path_rsp_valid,
    output acl_rsp_t path_rsp,

    // Port searches of the key stage, and the ACL
    input  logic     key_search_valid,
    input  search_t  key_search,
    output logic     search_valid,
    output search_t  search,
    output logic     acl_valid,
    input  logic     acl_ready,
    output acl_req_t acl_req,
    input  logic     acl_rsp_valid,
    input  acl_rsp_t acl_rsp
);

  // ==========================================================================
  // Search ahead of the lookup
  // ==========================================================================

  // The sweeper's search takes a cycle that the key stage leaves free, and
  // its lookup may start AclSearchDistance cycles later
  localparam int unsigned DistanceBits = $clog2(AclSearchDistance + 1);

  typedef enum logic [1:0] {
    SWEEP_IDLE     = 2'd0,
    SWEEP_SEARCH   = 2'd1,
    SWEEP_DISTANCE = 2'd2,
    SWEEP_LOOKUP   = 2'd3
  } sweep_state_e;

  sweep_state_e                    state_q;
  logic         [DistanceBits-1:0] distance_q;
  logic                            sweep_search;
  logic                            sweep_start;
  logic         [   ShareBits-1:0] passed_q;
  logic                            share_due;
  logic                            sweep_turn;

  assign sweep_search = state_q == SWEEP_SEARCH && !key_search_valid;
  assign search_valid = key_search_valid || sweep_search;

  always_comb begin
    search = key_search;
    if (!key_search_valid) begin
      search                  = '0;
      search.src_port         = sweep_req.key.src_port;
      search.dst_port         = sweep_req.key.dst_port;
      search.generation       = sweep_req.generation;
      search.tag              = sweep_req.tag;
      search.tag[SweepTagBit] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= SWEEP_IDLE;
      distance_q <= '0;
    end else begin
      unique case (state_q)
        SWEEP_IDLE: begin
          if (sweep_valid) state_q <= SWEEP_SEARCH;
        end
        SWEEP_SEARCH: begin
          if (sweep_search) begin
            state_q    <= SWEEP_DISTANCE;
            distance_q <= DistanceBits'(1);
          end
        end
        SWEEP_DISTANCE: begin
          distance_q <= distance_q + 1'b1;
          if (distance_q == DistanceBits'(AclSearchDistance - 1)) state_q <= SWEEP_LOOKUP;
        end
        SWEEP_LOOKUP: begin
          if (sweep_start) state_q <= SWEEP_IDLE;
        end
        default: state_q <= SWEEP_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Lookup slots
  // ==========================================================================

  // The sweeper takes slots the lookup path leaves idle, and every SHARE-th
  // slot while it waits, so that a walk ends under a flood. An idle slot is
  // one whose ready cycle finds no lookup waiting, because the lookup path
  // refills its request in the cycles after a start. A request that the ACL
  // has not taken keeps the port.
  logic held_q;
  logic held_sweep_q;
  logic sweep_select;

  assign share_due = passed_q == ShareBits'(SHARE - 1);
  assign sweep_turn = held_q ? held_sweep_q
      : (state_q == SWEEP_LOOKUP && ((acl_ready && !path_valid) || share_due));

  // The request select leaves out the ACL's ready, so that no path from
  // the ready reaches the wide request. It differs from the turn only in a
  // cycle without a request to the ACL.
  assign sweep_select = held_q ? held_sweep_q
      : (state_q == SWEEP_LOOKUP && (!path_valid || share_due));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      held_sweep_q <= 1'b0;
    end else begin
      held_q       <= acl_valid && !acl_ready;
      held_sweep_q <= sweep_turn;
    end
  end

  assign sweep_start = sweep_turn && acl_ready;
  assign sweep_ready = sweep_start;
  assign path_ready  = acl_ready && !sweep_turn;
  assign acl_valid   = sweep_turn || path_valid;

  always_comb begin
    acl_req = path_req;
    if (sweep_select) begin
      acl_req                  = sweep_req;
      acl_req.tag[SweepTagBit] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_q <= '0;
    end else if (state_q != SWEEP_LOOKUP || sweep_start) begin
      passed_q <= '0;
    end else if (path_valid && path_ready && !share_due) begin
      passed_q <= passed_q + 1'b1;
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================

  assign sweep_rsp_valid = acl_rsp_valid && acl_rsp.tag[SweepTagBit];
  assign path_rsp_valid  = acl_rsp_valid && !acl_rsp.tag[SweepTagBit];
  assign sweep_rsp       = acl_rsp;
  assign path_rsp        = acl_rsp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_path_tags :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_valid |-> !path_req.tag[SweepTagBit] && !(key_search_valid && key_search.tag[SweepTagBit]))
  else $error("sweeper ACL: lookup path tag in the sweeper's range");

  a_sweep_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid && !sweep_ready |=> sweep_valid && $stable(
      sweep_req
  ))
  else $error("sweeper ACL: request changed while waiting");

  // A waiting sweeper lookup is not passed over once its share is due
  a_share_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_due && state_q == SWEEP_LOOKUP && !held_q |-> !(path_valid && path_ready))
  else $error("sweeper ACL: lookup path took the sweeper's slot");

  a_select_on_turn :
  assert property (@(posedge clk) disable iff (!rst_n) acl_valid |-> sweep_select == sweep_turn)
  else $error("sweeper ACL: request select differs from the turn");

  a_acl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      acl_valid && !acl_ready |=> acl_valid && $stable(
      acl_req
  ))
  else $error("sweeper ACL: request to the ACL changed while waiting");
`endif

endmodule
