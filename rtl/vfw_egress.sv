// ============================================================================
// vfw_egress.sv : per-port reorder window, TX queue and host copy
// ============================================================================

module vfw_egress
  import vfw_pkg::*;
#(
    parameter vfw_cfg_t CFG         = VfwCfgFull,
    parameter bit       PORT        = 1'b0,
    parameter type      decision_t  = vfw_decision_t,
    parameter type      eof_t       = vfw_eof_t,
    parameter type      cmd_t       = vfw_lane_cmd_t,
    parameter type      lane_beat_t = vfw_lane_beat_t,
    parameter type      fate_t      = vfw_fate_t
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

    output logic                        lane_cmd_valid,
    input  logic                        lane_cmd_ready,
    output cmd_t                        lane_cmd,
    input  logic                        lane_valid,
    output logic                        lane_ready,
    input  lane_beat_t                  lane_beat,
    input  logic                        lane_done_valid,
    input  logic       [WindowBits-1:0] lane_done_index,

    output logic      tx_valid,
    input  logic      tx_ready,
    output vfw_beat_t tx_beat,

    output logic           host_valid,
    input  logic           host_ready,
    output vfw_beat_t      host_beat,
    output vfw_host_user_t host_user,

    output logic  fate_valid,
    output fate_t fate,
    output logic  host_cut
);

  localparam int unsigned TxDepth = 4;

  // ==========================================================================
  // Reorder window
  // ==========================================================================

  logic           copy_read;
  vfw_host_user_t copy_user;

  vfw_egress_window #(
      .DEPTH     (CFG.window_depth),
      .PORT      (PORT),
      .decision_t(decision_t),
      .eof_t     (eof_t),
      .cmd_t     (cmd_t),
      .fate_t    (fate_t)
  ) u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_req     (alloc_req),
      .alloc_grant   (alloc_grant),
      .alloc_index   (alloc_index),
      .decision_valid(decision_valid),
      .decision      (decision),
      .eof_valid     (eof_valid),
      .eof           (eof),
      .cmd_valid     (lane_cmd_valid),
      .cmd_ready     (lane_cmd_ready),
      .cmd           (lane_cmd),
      .done_valid    (lane_done_valid),
      .done_index    (lane_done_index),
      .fate_valid    (fate_valid),
      .fate          (fate),
      .meta_valid    (copy_read),
      .meta_index    (lane_beat.index),
      .meta_user     (copy_user)
  );

  // ==========================================================================
  // Lane intake
  // ==========================================================================

  logic lane_take;
  logic tx_full;

  // Only TX beats wait. A host beat is always taken, so the host never holds
  // up the lane.
  assign lane_ready = !tx_full || !lane_beat.to_tx;
  assign lane_take  = lane_valid && lane_ready;

  // ==========================================================================
  // TX beat queue
  // ==========================================================================

  logic tx_empty;
  logic tx_take;

  vfw_egress_fifo #(
      .DEPTH (TxDepth),
      .item_t(vfw_beat_t),
      .SHIFT (1'b1)
  ) u_tx_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lane_take && lane_beat.to_tx),
      .push_item(lane_beat.beat),
      .full     (tx_full),
      .pop      (tx_take),
      .pop_item (tx_beat),
      .empty    (tx_empty)
  );

  // A frame starts only once its first beat is queued. The lane then brings
  // one beat per cycle, so the queue cannot run dry before tlast.
  assign tx_valid = !tx_empty;
  assign tx_take  = tx_valid && tx_ready;

  // ==========================================================================
  // TX starts
  // ==========================================================================

  // First beats queued and not yet taken by the TX port. A mirror copy may
  // take the host stream once this falls to zero, because TX then sends its
  // frame to the end without a pause.
  logic       tx_open_q;
  logic [2:0] tx_starts_q;
  logic       tx_start_in;
  logic       tx_start_out;
  logic       tx_waiting;

  assign tx_start_in  = lane_take && lane_beat.to_tx && lane_beat.first;
  assign tx_start_out = tx_take && !tx_open_q;
  assign tx_waiting   = tx_starts_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_open_q   <= 1'b0;
      tx_starts_q <= '0;
    end else begin
      if (tx_take) begin
        tx_open_q <= !tx_beat.last;
      end
      tx_starts_q <= tx_starts_q + 3'(tx_start_in) - 3'(tx_start_out);
    end
  end

  // ==========================================================================
  // Host copy
  // ==========================================================================

  logic      host_in_valid_q;
  logic      host_in_first_q;
  logic      host_in_tx_q;
  vfw_beat_t host_in_beat_q;
  logic      host_cut_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_in_valid_q <= 1'b0;
      host_in_first_q <= 1'b0;
      host_in_tx_q    <= 1'b0;
    end else begin
      host_in_valid_q <= lane_take && lane_beat.to_host;
      host_in_first_q <= lane_beat.first;
      host_in_tx_q    <= lane_beat.to_tx;
    end
  end

  // The host FIFO reads the beat only while its valid is set
  always_ff @(posedge clk) begin
    host_in_beat_q <= lane_beat.beat;
  end

  // The window reads a copy's fields as its first beat is taken, and they are
  // ready when that beat enters the host FIFO in the next cycle.
  assign copy_read = lane_take && lane_beat.to_host && lane_beat.first;

  vfw_egress_host_fifo #(
      .DEPTH(CFG.host_fifo_beats)
  ) u_host_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (host_in_valid_q),
      .in_first  (host_in_first_q),
      .in_tx     (host_in_tx_q),
      .in_beat   (host_in_beat_q),
      .in_user   (copy_user),
      .tx_waiting(tx_waiting),
      .out_valid (host_valid),
      .out_ready (host_ready),
      .out_beat  (host_beat),
      .out_user  (host_user),
      .cut       (host_cut_now)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cut <= 1'b0;
    end else begin
      host_cut <= host_cut_now;
    end
  end

  // ==========================================================================
  // Unused inputs
  // ==========================================================================

  // The truncated flag is already folded into the beat's last and error bits.
  logic unused_inputs;

  assign unused_inputs = lane_beat.truncated;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  logic lane_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_open_q <= 1'b0;
    end else begin
      if (lane_take) begin
        lane_open_q <= !lane_beat.beat.last;
      end
    end
  end

  a_tx_starts_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_starts_q <= 3'(TxDepth));

  a_tx_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) tx_open_q |-> tx_valid);

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_beat
  ));

  a_tx_ready_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n) tx_open_q |-> tx_ready);

  a_host_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_valid && !host_ready |=> host_valid && $stable(
      host_beat
  ) && $stable(
      host_user
  ));

  a_lane_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid |-> lane_beat.first == !lane_open_q);

  a_lane_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) lane_open_q |-> lane_valid);

`endif

endmodule
