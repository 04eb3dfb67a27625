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
  // has ended a frame. The boundary sample runs through reset as well, so a
  // frame that starts in the first cycle after reset is accepted when the
  // port was at a boundary in the last cycle of reset.
  logic boundary_q;
  logic synced_q;
  logic in_frame_q;
  logic accepted_q;
  logic first_beat;

  always_ff @(posedge clk) begin
    boundary_q <= !rx_tvalid || rx_tlast;
  end

  assign first_beat = rx_tvalid && !in_frame_q && (synced_q || boundary_q);
  assign alloc_req  = first_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced_q   <= 1'b0;
      in_frame_q <= 1'b0;
      accepted_q <= 1'b0;
    end else begin
      if (!rx_tvalid || rx_tlast) begin
        synced_q <= 1'b1;
      end

      if (first_beat) begin
        in_frame_q <= !rx_tlast;
        accepted_q <= alloc_grant;
      end else if (rx_tvalid && rx_tlast) begin
        in_frame_q <= 1'b0;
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

  always_ff @(posedge clk) begin
    if (pass) begin
      out_beat.data  <= rx_tdata;
      out_beat.keep  <= rx_tkeep;
      out_beat.last  <= rx_tlast;
      out_beat.error <= rx_tlast && rx_tuser;
    end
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
