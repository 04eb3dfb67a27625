// ============================================================================
// vfw_rx_gate.sv : RX framing and reorder window admission
// ============================================================================

module vfw_rx_gate
  import vfw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                rx_tvalid,
    input logic [BeatBits-1:0] rx_tdata,
    input logic [KeepBits-1:0] rx_tkeep,
    input logic                rx_tlast,
    input logic                rx_tuser,

    output logic                  alloc_req,
    input  logic                  alloc_grant,
    input  logic [WindowBits-1:0] alloc_index,

    output logic                       out_valid,
    output logic                       out_sof,
    output vfw_beat_t                  out_beat,
    output logic      [WindowBits-1:0] out_index,

    output logic window_full
);

  // ==========================================================================
  // Frame boundary tracking
  // ==========================================================================

  // The MAC has no tready, so a frame may already be under way when reset
  // ends. The port is taken as at a frame boundary once it has been idle or
  // has ended a frame. A frame that starts in the first cycle after reset is
  // accepted when the port was at a boundary in the last cycle of reset.
  logic synced_q;
  logic in_frame_q;
  logic accepted_q;
  logic start_ok_q;
  logic at_end;
  logic first_beat;
  logic in_frame_next;

  assign at_end     = !rx_tvalid || rx_tlast;
  assign first_beat = rx_tvalid && start_ok_q;
  assign alloc_req  = first_beat;

  always_comb begin
    in_frame_next = in_frame_q;
    if (first_beat) begin
      in_frame_next = !rx_tlast;
    end else if (rx_tvalid && rx_tlast) begin
      in_frame_next = 1'b0;
    end
  end

  // Whether a beat in the next cycle starts a frame, held in one register so
  // that rx_tvalid meets a single gate on its way to the window. It has no
  // reset because it samples the port through reset, and takes rst_n as data
  // to do so.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_ok_q <= at_end;
    end else begin
      start_ok_q <= !in_frame_next && (synced_q || at_end);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q   <= 1'b0;
      in_frame_q <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (at_end) begin
        synced_q <= 1'b1;
      end

      in_frame_q <= in_frame_next;

      if (first_beat) begin
        accepted_q <= alloc_grant;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  logic pass;

  assign pass = first_beat ? alloc_grant : (rx_tvalid && in_frame_q && accepted_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_sof     <= 1'b0;
      window_full <= 1'b0;
    end else begin
      out_valid   <= pass;
      out_sof     <= first_beat && alloc_grant;
      window_full <= first_beat && !alloc_grant;
    end
  end

  // The beat register loads in every cycle and out_valid qualifies it. An
  // enable from pass would put the window's grant, which comes back from the
  // egress unit in the same cycle as rx_tvalid, in front of every data bit.
  always_ff @(posedge clk) begin
    out_beat.data  <= rx_tdata;
    out_beat.keep  <= rx_tkeep;
    out_beat.last  <= rx_tlast;
    out_beat.error <= rx_tlast && rx_tuser;
    if (first_beat) begin
      out_index <= alloc_index;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Beats of a passed frame are contiguous
  property p_contiguous;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_beat.last |=> out_valid;
  endproperty
  a_contiguous :
  assert property (p_contiguous);

  // A first beat is never passed inside an open frame
  property p_sof_boundary;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_beat.last |=> !out_sof;
  endproperty
  a_sof_boundary :
  assert property (p_sof_boundary);

  a_full_only_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) window_full |-> !out_sof);
`endif

endmodule
