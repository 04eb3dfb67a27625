// ============================================================================
// vfw_egress_window_check.sv : release and retire order of the reorder window
// ============================================================================

module vfw_egress_window_check
  import vfw_pkg::*;
#(
    parameter  int unsigned DEPTH     = 64,
    parameter  bit          PORT      = 1'b0,
    localparam int unsigned IndexBits = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic                           alloc_req,
    input logic                           alloc_grant,
    input logic          [WindowBits-1:0] alloc_index,
    input logic                           decision_valid,
    input vfw_decision_t                  decision,
    input logic                           eof_valid,
    input vfw_eof_t                       eof,
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input vfw_lane_cmd_t                  cmd,
    input logic                           done_valid,
    input logic          [WindowBits-1:0] done_index,
    input logic                           fate_valid,
    input vfw_fate_t                      fate,

    // Window state, tied to the shadow state by the invariants below
    input logic [IndexBits:0] tail_q,
    input logic [IndexBits:0] head_q,
    input logic [IndexBits:0] done_q,
    input logic [IndexBits:0] retire_q,
    input logic [  DEPTH-1:0] decided_q,
    input logic [  DEPTH-1:0] ended_q,
    input logic [  DEPTH-1:0] discarded_q,
    input logic [  DEPTH-1:0] no_buffer_q
);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [IndexBits:0] pointer_t;

  // ==========================================================================
  // Shadow state
  // ==========================================================================

  // Sequence pointers count allocations, releases (accepted commands), lane
  // completions, eofs and retirements (seen as fate reports).
  pointer_t             allocs_q;
  pointer_t             releases_q;
  pointer_t             dones_q;
  pointer_t             eofs_q;
  pointer_t             retires_q;
  logic     [DEPTH-1:0] released_q;
  logic     [DEPTH-1:0] decided_seen_q;
  logic     [DEPTH-1:0] ended_seen_q;
  logic     [DEPTH-1:0] done_seen_q;
  logic     [DEPTH-1:0] discard_seen_q;
  logic     [DEPTH-1:0] no_buffer_seen_q;
  logic     [      1:0] release_wait_q;
  logic     [      1:0] retire_wait_q;

  logic                 release_take;
  index_t               release_index;
  index_t               retire_index;
  index_t               cmd_index;
  index_t               decision_index;
  index_t               eof_index;
  index_t               done_entry;
  pointer_t             live;
  logic                 release_eligible;
  logic                 retire_eligible;

  assign release_take = cmd_valid && cmd_ready;
  assign release_index = releases_q[IndexBits-1:0];
  assign retire_index = retires_q[IndexBits-1:0];
  assign cmd_index = cmd.index[IndexBits-1:0];
  assign decision_index = decision.handle.index[IndexBits-1:0];
  assign eof_index = eof.handle.index[IndexBits-1:0];
  assign done_entry = done_index[IndexBits-1:0];
  assign live = allocs_q - retires_q - pointer_t'(fate_valid);

  // Head entry has everything it needs whatever its action
  assign release_eligible = (releases_q != allocs_q)
                            && decided_seen_q[release_index]
                            && ended_seen_q[release_index]
                            && !cmd_valid;
  assign retire_eligible = (retires_q != dones_q) && ended_seen_q[retire_index] && !fate_valid;

  function automatic logic in_range(input index_t index, input pointer_t low, input pointer_t high);
    index_t offset;
    offset = index - low[IndexBits-1:0];
    return {1'b0, offset} < pointer_t'(high - low);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocs_q         <= '0;
      releases_q       <= '0;
      dones_q          <= '0;
      eofs_q           <= '0;
      retires_q        <= '0;
      released_q       <= '0;
      decided_seen_q   <= '0;
      ended_seen_q     <= '0;
      done_seen_q      <= '0;
      discard_seen_q   <= '0;
      no_buffer_seen_q <= '0;
      release_wait_q   <= '0;
      retire_wait_q    <= '0;
    end else begin
      if (alloc_grant) begin
        allocs_q <= allocs_q + 1'b1;
      end
      if (release_take) begin
        releases_q                <= releases_q + 1'b1;
        released_q[cmd_index]     <= 1'b1;
        discard_seen_q[cmd_index] <= cmd.discard;
      end
      if (done_valid) begin
        dones_q                 <= dones_q + 1'b1;
        done_seen_q[done_entry] <= 1'b1;
      end
      if (eof_valid) begin
        eofs_q                      <= eofs_q + 1'b1;
        ended_seen_q[eof_index]     <= 1'b1;
        no_buffer_seen_q[eof_index] <= eof.no_buffer;
      end
      if (decision_valid) begin
        decided_seen_q[decision_index] <= 1'b1;
      end
      if (fate_valid) begin
        retires_q                    <= retires_q + 1'b1;
        released_q[retire_index]     <= 1'b0;
        decided_seen_q[retire_index] <= 1'b0;
        ended_seen_q[retire_index]   <= 1'b0;
        done_seen_q[retire_index]    <= 1'b0;
      end
      release_wait_q <= release_eligible ? release_wait_q + 1'b1 : '0;
      retire_wait_q  <= retire_eligible ? retire_wait_q + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Decisions for allocated, undecided entries; eofs in allocation order;
  // lane completions in command order.
  logic decision_legal;
  logic eof_legal;
  logic done_legal;

  assign decision_legal = !decision_valid
      || ((decision.handle.index >> IndexBits) == '0
          && decision.handle.port == PORT
          && in_range(
      decision_index, retires_q, allocs_q
  ) && !decided_seen_q[decision_index]);

  assign eof_legal = !eof_valid
      || ((eof.handle.index >> IndexBits) == '0
          && eofs_q != allocs_q
          && eof_index == eofs_q[IndexBits-1:0]);

  assign done_legal = !done_valid
      || ((done_index >> IndexBits) == '0
          && dones_q != releases_q
          && done_entry == dones_q[IndexBits-1:0]);

  // Assumed in the proof, checked in simulation
`ifdef FORMAL
  e_decision :
  assume property (@(posedge clk) !rst_n || decision_legal);

  e_eof :
  assume property (@(posedge clk) !rst_n || eof_legal);

  e_done :
  assume property (@(posedge clk) !rst_n || done_legal);
`else
  e_decision :
  assert property (@(posedge clk) !rst_n || decision_legal);

  e_eof :
  assert property (@(posedge clk) !rst_n || eof_legal);

  e_done :
  assert property (@(posedge clk) !rst_n || done_legal);
`endif

`ifdef FORMAL
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    if (!started) begin
      assume (!rst_n);
    end
  end
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  // Allocation in order, and only while fewer than DEPTH entries are live
  p_alloc_order :
  assert property (@(posedge clk) !rst_n || !alloc_grant
      || alloc_index == WindowBits'(allocs_q[IndexBits-1:0]));

  p_alloc_grant :
  assert property (@(posedge clk) !rst_n || !alloc_req
      || (alloc_grant == (live < pointer_t'(DEPTH))));

  // Release in allocation order, of an allocated handle, exactly once
  p_release_order :
  assert property (@(posedge clk) !rst_n || !release_take
      || (cmd.index == WindowBits'(release_index)
          && releases_q != allocs_q
          && !released_q[cmd_index]
          && decided_seen_q[cmd_index]));

  // Retire in allocation order, exactly once, after release, done and eof
  p_retire_order :
  assert property (@(posedge clk) !rst_n || !fate_valid
      || (retires_q != dones_q
          && released_q[retire_index]
          && done_seen_q[retire_index]
          && ended_seen_q[retire_index]
          && fate.dropped == (discard_seen_q[retire_index] || no_buffer_seen_q[retire_index])));

  // A decided and ended head is released, and a finished entry retired,
  // within two cycles
  p_release_progress :
  assert property (@(posedge clk) !rst_n || release_wait_q < 2'd2);

  p_retire_progress :
  assert property (@(posedge clk) !rst_n || retire_wait_q < 2'd2);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  c_refused :
  cover property (@(posedge clk) rst_n && alloc_req && !alloc_grant);

  c_wrapped :
  cover property (@(posedge clk) rst_n && fate_valid && retires_q == pointer_t'(DEPTH + 1));

  c_out_of_order :
  cover property (@(posedge clk) rst_n && decision_valid
      && decision_index != release_index && !decided_seen_q[release_index]
      && releases_q != allocs_q);

  // ==========================================================================
  // Invariants
  // ==========================================================================

  i_tail :
  assert property (@(posedge clk) !rst_n || tail_q == allocs_q);

  i_head :
  assert property (@(posedge clk) !rst_n || head_q == releases_q + pointer_t'(cmd_valid));

  i_done :
  assert property (@(posedge clk) !rst_n || done_q == dones_q);

  i_retire :
  assert property (@(posedge clk) !rst_n || retire_q == retires_q + pointer_t'(fate_valid));

  i_pointers :
  assert property (@(posedge clk) !rst_n
      || (pointer_t'(allocs_q - retires_q) <= pointer_t'(DEPTH)
          && pointer_t'(releases_q - retires_q) <= pointer_t'(allocs_q - retires_q)
          && pointer_t'(dones_q - retires_q) <= pointer_t'(releases_q - retires_q)
          && pointer_t'(eofs_q - retires_q) <= pointer_t'(allocs_q - retires_q)
          && (fate_valid ? retires_q != dones_q && retires_q != eofs_q : 1'b1)));

  i_command :
  assert property (@(posedge clk) !rst_n || !cmd_valid
      || (cmd.index == WindowBits'(release_index)
          && releases_q != allocs_q
          && discarded_q[cmd_index] == cmd.discard
          && decided_seen_q[cmd_index]));

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry

    localparam index_t Entry = index_t'(i);

    logic retiring;

    assign retiring = fate_valid && (retire_index == Entry);

    i_released :
    assert property (@(posedge clk) !rst_n || released_q[i] == in_range(
        Entry, retires_q, releases_q
    ));

    i_done_seen :
    assert property (@(posedge clk) !rst_n || done_seen_q[i] == in_range(
        Entry, retires_q, dones_q
    ));

    i_ended_seen :
    assert property (@(posedge clk) !rst_n || ended_seen_q[i] == in_range(
        Entry, retires_q, eofs_q
    ));

    i_decided_seen :
    assert property (@(posedge clk) !rst_n || !decided_seen_q[i] || in_range(
        Entry, retires_q, allocs_q
    ));

    i_released_decided :
    assert property (@(posedge clk) !rst_n || !released_q[i] || decided_seen_q[i]);

    i_decided :
    assert property (@(posedge clk) !rst_n || decided_q[i] == (decided_seen_q[i] && !retiring));

    i_ended :
    assert property (@(posedge clk) !rst_n || ended_q[i] == (ended_seen_q[i] && !retiring));

    i_no_buffer :
    assert property (@(posedge clk) !rst_n || !ended_seen_q[i]
        || no_buffer_q[i] == no_buffer_seen_q[i]);

    i_discarded :
    assert property (@(posedge clk) !rst_n || !released_q[i]
        || discarded_q[i] == discard_seen_q[i]);

  end

endmodule
