// ============================================================================
// vfw_lookup_frames.sv : per-frame last-beat and update status
// ============================================================================

// Sizes follow the handle width, so the configuration is unused
/* verilator lint_off UNUSEDPARAM */
module vfw_lookup_frames
  import vfw_pkg::*;
  import vfw_lookup_pkg::*;
#(
    parameter  vfw_cfg_t    CFG         = VfwCfgDefault,
    parameter  type         eof_t       = vfw_eof_t,
    parameter  int unsigned APPLY_DEPTH = 8,
    localparam int unsigned EntryBits   = TrackerBits
) (
    input logic clk,
    input logic rst_n,

    // Last beats, decisions that left for the windows, decisions made
    input logic        [Ports-1:0] eof_valid,
    input eof_t        [Ports-1:0] eof,
    input logic        [Ports-1:0] released_valid,
    input vfw_handle_t [Ports-1:0] released_handle,
    input logic                    decided,
    input vfw_handle_t             decided_handle,

    // Frames that joined an entry
    input logic                        join_valid,
    input vfw_handle_t                 join_handle,
    input logic        [EntryBits-1:0] join_entry,

    // A checked frame whose update waits for its last beat
    input logic                  set_pending,
    input logic [HandleBits-1:0] set_pending_handle,
    input logic                  set_pending_noop,

    // Last beat of the frame in the state stage, this cycle's included
    input  logic [HandleBits-1:0] query_handle,
    output logic                  query_eof,
    output logic                  query_error,

    // Updates whose last beat came after their check
    output logic       apply_valid,
    output vfw_apply_t apply_head,
    input  logic       apply_take
);

  typedef logic [HandleBits-1:0] handle_bits_t;
  typedef logic [EntryBits-1:0] entry_t;

  // ==========================================================================
  // Flags per handle
  // ==========================================================================

  // A handle's frame is done with once both its decision has left and its
  // last beat is in. Both bits then clear, so the flags always belong to the
  // frame that holds the handle now.
  logic   [Handles-1:0] eof_seen_q;
  logic   [Handles-1:0] eof_error_q;
  logic   [Handles-1:0] released_q;
  logic   [Handles-1:0] apply_pending_q;
  logic   [Handles-1:0] apply_noop_q;
  logic   [Handles-1:0] decided_q;
  entry_t               handle_entry_q  [Handles];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eof_seen_q      <= '0;
      eof_error_q     <= '0;
      released_q      <= '0;
      apply_pending_q <= '0;
      apply_noop_q    <= '0;
      decided_q       <= '0;
    end else begin
      logic [Handles-1:0] seen;
      logic [Handles-1:0] decisions;
      logic [Handles-1:0] released;
      seen      = eof_seen_q;
      released  = released_q;
      decisions = decided_q;
      if (decided) begin
        decisions[handle_bits_t'(decided_handle)] = 1'b1;
      end
      for (int p = 0; p < Ports; p++) begin
        handle_bits_t h;
        h = handle_bits_t'(eof[p].handle);
        if (eof_valid[p]) begin
          seen[h] = 1'b1;
          eof_error_q[h]     <= eof[p].error || eof[p].no_buffer;
          apply_pending_q[h] <= 1'b0;
        end
        if (released_valid[p]) begin
          released[handle_bits_t'(released_handle[p])]  = 1'b1;
          decisions[handle_bits_t'(released_handle[p])] = 1'b0;
        end
      end
      for (int h = 0; h < Handles; h++) begin
        if (seen[h] && released[h]) begin
          seen[h]     = 1'b0;
          released[h] = 1'b0;
        end
      end
      eof_seen_q <= seen;
      released_q <= released;
      decided_q  <= decisions;
      if (set_pending) begin
        apply_pending_q[set_pending_handle] <= 1'b1;
        apply_noop_q[set_pending_handle]    <= set_pending_noop;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_valid) begin
      handle_entry_q[handle_bits_t'(join_handle)] <= join_entry;
    end
  end

  // A last beat in this cycle counts, so that a check and its last beat in
  // one cycle apply the update in one pass
  always_comb begin
    query_eof   = eof_seen_q[query_handle];
    query_error = eof_error_q[query_handle];
    for (int p = 0; p < Ports; p++) begin
      if (eof_valid[p] && handle_bits_t'(eof[p].handle) == query_handle) begin
        query_eof   = 1'b1;
        query_error = eof[p].error || eof[p].no_buffer;
      end
    end
  end

  // ==========================================================================
  // Update queue
  // ==========================================================================

  logic       [                Ports-1:0] apply_push;
  vfw_apply_t [                Ports-1:0] apply_push_data;
  logic       [$clog2(APPLY_DEPTH+1)-1:0] apply_count;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      handle_bits_t h;
      h                         = handle_bits_t'(eof[p].handle);
      apply_push[p]             = eof_valid[p] && apply_pending_q[h];
      apply_push_data[p].handle = eof[p].handle;
      apply_push_data[p].entry  = handle_entry_q[h];
      apply_push_data[p].error  = eof[p].error || eof[p].no_buffer;
      apply_push_data[p].noop   = apply_noop_q[h];
    end
  end

  vfw_lookup_fifo #(
      .DEPTH (APPLY_DEPTH),
      .WRITES(Ports),
      .data_t(vfw_apply_t)
  ) u_applies (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (apply_push),
      .push_data(apply_push_data),
      .pop      (apply_take),
      .out_valid(apply_valid),
      .out_data (apply_head),
      .count    (apply_count)
  );

  // ==========================================================================
  // Unused fields
  // ==========================================================================

  // The frame length of a last beat is counted elsewhere
  logic unused_fields;

  assign unused_fields = ^{eof[0].length, eof[1].length, apply_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_decision_per_handle :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided |-> !decided_q[handle_bits_t'(decided_handle)])
  else $error("frames: second decision for one frame");

  a_pending_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_pending |-> !apply_pending_q[set_pending_handle])
  else $error("frames: update pending twice for one frame");

  a_pending_before_eof :
  assert property (@(posedge clk) disable iff (!rst_n)
      set_pending |-> !eof_seen_q[set_pending_handle])
  else $error("frames: update left pending for a frame whose last beat is in");
`endif

endmodule
/* verilator lint_on UNUSEDPARAM */
