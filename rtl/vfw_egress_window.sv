// ============================================================================
// vfw_egress_window.sv : reorder window of one ingress port
// ============================================================================

module vfw_egress_window
  import vfw_pkg::*;
#(
    parameter  int unsigned DEPTH      = 64,
    parameter  bit          PORT       = 1'b0,
    parameter  type         decision_t = vfw_decision_t,
    parameter  type         eof_t      = vfw_eof_t,
    parameter  type         cmd_t      = vfw_lane_cmd_t,
    parameter  type         fate_t     = vfw_fate_t,
    localparam int unsigned IndexBits  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  alloc_req,
    output logic                  alloc_grant,
    output logic [WindowBits-1:0] alloc_index,

    input logic      decision_valid,
    input decision_t decision,

    input logic eof_valid,
    input eof_t eof,

    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,

    input logic                  done_valid,
    input logic [WindowBits-1:0] done_index,

    output logic  fate_valid,
    output fate_t fate,

    input  logic                            meta_valid,
    input  logic           [WindowBits-1:0] meta_index,
    output vfw_host_user_t                  meta_user
);

  typedef logic [IndexBits-1:0] index_t;
  typedef logic [IndexBits:0] pointer_t;

  // Decision fields read only when an entry retires
  typedef struct packed {
    vfw_reason_e         reason;
    logic                rule_valid;
    logic [RuleBits-1:0] rule;
  } outcome_t;

  // Decision fields read only for a host copy
  typedef struct packed {
    logic                generation;
    logic                rule_valid;
    logic [RuleBits-1:0] rule;
    vfw_source_e         source;
    logic [ZoneBits-1:0] zone;
  } copy_t;

  // The stores sit in register-file macros. The proofs keep them in the
  // wrapper's flops.
`ifdef FORMAL
  localparam bit StoresInMacros = 1'b0;
`else
  localparam bit StoresInMacros = 1'b1;
`endif

  // ==========================================================================
  // Pointers and entry state
  // ==========================================================================

  // Entries from retire_q to tail_q are allocated. Of these, head_q marks the
  // first one not yet released and done_q the first one the lane has not
  // finished.
  pointer_t                tail_q;
  pointer_t                head_q;
  pointer_t                done_q;
  pointer_t                retire_q;
  logic        [DEPTH-1:0] decided_q;
  logic        [DEPTH-1:0] ended_q;
  logic        [DEPTH-1:0] discarded_q;
  logic        [DEPTH-1:0] no_buffer_q;
  logic        [DEPTH-1:0] mirror_q;
  logic        [DEPTH-1:0] error_q;
  vfw_action_e             action_q       [DEPTH];

  pointer_t                used;
  logic                    full;

  index_t                  decision_index;
  index_t                  eof_index;
  index_t                  head_index;
  index_t                  retire_index;

  assign used           = tail_q - retire_q;
  assign full           = used[IndexBits];
  assign decision_index = decision.handle.index[IndexBits-1:0];
  assign eof_index      = eof.handle.index[IndexBits-1:0];
  assign head_index     = head_q[IndexBits-1:0];
  assign retire_index   = retire_q[IndexBits-1:0];

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic alloc_fire;

  assign alloc_grant = alloc_req && !full;
  assign alloc_index = WindowBits'(tail_q[IndexBits-1:0]);
  assign alloc_fire  = alloc_grant;

  // ==========================================================================
  // Release at the head
  // ==========================================================================

  vfw_action_e head_action;
  logic        head_mirror;
  logic        head_error;
  logic        head_no_buffer;
  logic        head_open;
  logic        head_decided;
  logic        head_ended;
  logic        head_pass;
  logic        head_ready;
  logic        head_discard;
  logic        release_fire;

  assign head_action    = action_q[head_index];
  assign head_mirror    = mirror_q[head_index];
  assign head_error     = error_q[head_index];
  assign head_no_buffer = no_buffer_q[head_index];
  assign head_open      = head_q != tail_q;
  assign head_decided   = decided_q[head_index];
  assign head_ended     = ended_q[head_index];
  assign head_pass      = (head_action == ACT_FORWARD) || (head_action == ACT_PUNT);

  // A forward or punt goes at once. A drop waits for the eof so that the lane
  // never walks a chain the writer is still extending.
  assign head_ready     = head_open && head_decided && (head_pass || head_ended);
  assign head_discard   = !head_pass || (head_ended && (head_no_buffer || head_error));
  assign release_fire   = head_ready && (!cmd_valid || cmd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (release_fire) begin
      cmd_valid <= 1'b1;
    end else if (cmd_ready) begin
      cmd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (release_fire) begin
      cmd.index <= WindowBits'(head_index);
      cmd.discard <= head_discard;
      cmd.to_tx <= !head_discard && (head_action == ACT_FORWARD);
      cmd.to_host <= !head_discard
          && ((head_action == ACT_PUNT)
              || ((head_action == ACT_FORWARD) && head_mirror));
    end
  end

  // ==========================================================================
  // Retire
  // ==========================================================================

  vfw_action_e                    retire_action;
  logic                           retire_mirror;
  logic                           retire_no_buffer;
  logic                           retire_dropped;
  logic                           retire_lost;
  logic                           retire_fire;
  outcome_t                       outcome_rdata;
  logic        [FrameLenBits-1:0] length_rdata;

  assign retire_action    = action_q[retire_index];
  assign retire_mirror    = mirror_q[retire_index];
  assign retire_no_buffer = no_buffer_q[retire_index];
  assign retire_dropped   = discarded_q[retire_index];

  // A frame tail-dropped after its release was cut short on TX, and it
  // counts as no_buffer like one discarded whole.
  assign retire_lost      = retire_dropped || retire_no_buffer;

  // The eof is awaited as well because a truncated frame can finish on the
  // lane before its eof comes in, and the entry must not be reused until then.
  assign retire_fire      = (retire_q != done_q) && ended_q[retire_index];

  // The flags of the retiring entry are registered beside the store reads,
  // and the report is put together from both in the next cycle.
  logic fate_lost_q;
  logic fate_no_buffer_q;
  logic fate_denied_q;
  logic fate_to_tx_q;
  logic fate_to_host_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fate_valid <= 1'b0;
    end else begin
      fate_valid <= retire_fire;
    end
  end

  // A host copy is due once its frame is released, also when a later tail
  // drop ends it.
  always_ff @(posedge clk) begin
    if (retire_fire) begin
      fate_lost_q <= retire_lost;
      fate_no_buffer_q <= retire_no_buffer;
      fate_denied_q <= (retire_action != ACT_FORWARD) && (retire_action != ACT_PUNT);
      fate_to_tx_q <= !retire_lost && (retire_action == ACT_FORWARD);
      fate_to_host_q   <= !retire_dropped
          && ((retire_action == ACT_PUNT)
              || ((retire_action == ACT_FORWARD) && retire_mirror));
    end
  end

  always_comb begin
    fate.port       = PORT;
    fate.dropped    = fate_lost_q;
    fate.to_tx      = fate_to_tx_q;
    fate.to_host    = fate_to_host_q;
    fate.rule_valid = outcome_rdata.rule_valid;
    fate.rule       = outcome_rdata.rule;
    fate.length     = length_rdata;
    if (!fate_lost_q) begin
      fate.reason = DROP_NONE;
    end else if (fate_no_buffer_q) begin
      fate.reason = DROP_NO_BUFFER;
    end else if (fate_denied_q) begin
      fate.reason = outcome_rdata.reason;
    end else begin
      fate.reason = DROP_RX_ERROR;
    end
  end

  // ==========================================================================
  // Pointer and flag update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q      <= '0;
      head_q      <= '0;
      done_q      <= '0;
      retire_q    <= '0;
      decided_q   <= '0;
      ended_q     <= '0;
      discarded_q <= '0;
    end else begin
      if (alloc_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (release_fire) begin
        head_q                  <= head_q + 1'b1;
        discarded_q[head_index] <= head_discard;
      end
      if (done_valid) begin
        done_q <= done_q + 1'b1;
      end
      if (retire_fire) begin
        retire_q                <= retire_q + 1'b1;
        decided_q[retire_index] <= 1'b0;
        ended_q[retire_index]   <= 1'b0;
      end
      if (decision_valid) begin
        decided_q[decision_index] <= 1'b1;
      end
      if (eof_valid) begin
        ended_q[eof_index] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entry stores
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (decision_valid) begin
      action_q[decision_index] <= decision.action;
      mirror_q[decision_index] <= decision.mirror;
    end
    if (eof_valid) begin
      error_q[eof_index]     <= eof.error;
      no_buffer_q[eof_index] <= eof.no_buffer;
    end
  end

  outcome_t outcome_wdata;
  copy_t    copy_wdata;

  assign outcome_wdata = '{
          reason: decision.reason,
          rule_valid: decision.rule_valid,
          rule: decision.rule
      };
  assign copy_wdata = '{
          generation: decision.generation,
          rule_valid: decision.rule_valid,
          rule: decision.rule,
          source: decision.source,
          zone: decision.zone
      };

  vfw_ram_1r1w #(
      .WIDTH      ($bits(outcome_t)),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(StoresInMacros)
  ) u_outcomes (
      .clk  (clk),
      .read (retire_fire),
      .raddr(retire_index),
      .rdata(outcome_rdata),
      .write(decision_valid),
      .waddr(decision_index),
      .wdata(outcome_wdata)
  );

  vfw_ram_1r1w #(
      .WIDTH      (FrameLenBits),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(StoresInMacros)
  ) u_lengths (
      .clk  (clk),
      .read (retire_fire),
      .raddr(retire_index),
      .rdata(length_rdata),
      .write(eof_valid),
      .waddr(eof_index),
      .wdata(eof.length)
  );

  // ==========================================================================
  // Host copy metadata
  // ==========================================================================

  // meta_user shows the entry read by the last meta_valid
  index_t meta_entry;
  copy_t  copy_rdata;
  logic   meta_mirror_q;

  assign meta_entry = meta_index[IndexBits-1:0];

  vfw_ram_1r1w #(
      .WIDTH      ($bits(copy_t)),
      .DEPTH      (DEPTH),
      .FORCE_MACRO(StoresInMacros)
  ) u_copies (
      .clk  (clk),
      .read (meta_valid),
      .raddr(meta_entry),
      .rdata(copy_rdata),
      .write(decision_valid),
      .waddr(decision_index),
      .wdata(copy_wdata)
  );

  always_ff @(posedge clk) begin
    if (meta_valid) begin
      meta_mirror_q <= action_q[meta_entry] == ACT_FORWARD;
    end
  end

  always_comb begin
    meta_user            = '0;
    meta_user.generation = copy_rdata.generation;
    meta_user.rule_valid = copy_rdata.rule_valid;
    meta_user.rule       = copy_rdata.rule;
    meta_user.source     = copy_rdata.source;
    meta_user.zone       = copy_rdata.zone;
    meta_user.mirror     = meta_mirror_q;
    meta_user.port       = PORT;
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // Upper index bits are zero below the full depth, and the port bit is
  // checked by an assertion only.
  logic unused_inputs;

  assign unused_inputs = ^{decision.handle, eof.handle, eof.length, done_index, meta_index};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  function automatic logic is_allocated(input logic [WindowBits-1:0] index);
    index_t offset;
    offset = index_t'(index) - retire_index;
    return {1'b0, offset} < used;
  endfunction

  // Frames finished by the lane, counted without the pending command
  pointer_t issued;
  pointer_t eof_next_q;

  assign issued = head_q - pointer_t'(cmd_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eof_next_q <= '0;
    end else if (eof_valid) begin
      eof_next_q <= eof_next_q + 1'b1;
    end
  end

  initial begin
    assert (DEPTH == (1 << IndexBits) && IndexBits <= WindowBits)
    else $error("window depth must be a power of two up to 64");
  end

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used <= pointer_t'(DEPTH));

  a_head_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pointer_t'(head_q - retire_q) <= used);

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      pointer_t'(done_q - retire_q) <= pointer_t'(issued - retire_q));

  a_grant_only_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_grant |-> alloc_req);

  a_decision_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> is_allocated(
      decision.handle.index
  ));

  a_decision_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> !decided_q[decision_index]);

  a_decision_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> decision.handle.port == PORT);

  a_eof_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) eof_valid |-> is_allocated(
      eof.handle.index
  ) && (eof_index == eof_next_q[IndexBits-1:0]) && !ended_q[eof_index]);

  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (done_q != issued) && (done_index == WindowBits'(done_q[IndexBits-1:0])));

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd.index == WindowBits'(pointer_t'(head_q - 1'b1) & pointer_t'(DEPTH - 1)));

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  a_retire_released :
  assert property (@(posedge clk) disable iff (!rst_n) retire_fire |-> decided_q[retire_index]);

`endif

endmodule
