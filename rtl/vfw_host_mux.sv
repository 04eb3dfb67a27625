// ============================================================================
// vfw_host_mux.sv : joins both lanes' host copies at frame boundaries
// ============================================================================

module vfw_host_mux
  import vfw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           [Ports-1:0] in_valid,
    output logic           [Ports-1:0] in_ready,
    input  vfw_beat_t      [Ports-1:0] in_beat,
    input  vfw_host_user_t [Ports-1:0] in_user,

    output logic                    host_tvalid,
    input  logic                    host_tready,
    output logic [    BeatBits-1:0] host_tdata,
    output logic [    KeepBits-1:0] host_tkeep,
    output logic                    host_tlast,
    output logic [HostUserBits-1:0] host_tuser
);

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  logic open_q;
  logic owner_q;
  logic last_q;
  logic select;
  logic advance;
  logic take;

  // Inside a copy the owner keeps the stream. Between copies the port that
  // did not go last wins when both wait.
  always_comb begin
    if (open_q) begin
      select = owner_q;
    end else if (in_valid[!last_q]) begin
      select = !last_q;
    end else begin
      select = last_q;
    end
  end

  assign advance  = !host_tvalid || host_tready;
  assign take     = in_valid[select] && advance;
  assign in_ready = advance ? (Ports'(1) << select) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      owner_q <= 1'b0;
      last_q  <= 1'b1;
    end else if (take) begin
      open_q <= !in_beat[select].last;
      if (!open_q) begin
        owner_q <= select;
        last_q  <= select;
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================

  vfw_beat_t      beat;
  vfw_host_user_t user;

  assign beat = in_beat[select];

  always_comb begin
    user       = open_q ? '0 : in_user[select];
    user.error = beat.last && beat.error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tvalid <= 1'b0;
    end else if (advance) begin
      host_tvalid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      host_tdata <= beat.data;
      host_tkeep <= beat.keep;
      host_tlast <= beat.last;
      host_tuser <= HostUserBits'(user);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_tvalid && !host_tready |=> host_tvalid
                                      && $stable(
      host_tdata
  ) && $stable(
      host_tkeep
  ) && $stable(
      host_tlast
  ) && $stable(
      host_tuser
  ));

  a_one_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));

  a_owner_kept :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> in_ready[!owner_q] == 1'b0);

  for (genvar p = 0; p < Ports; p++) begin : g_input
    a_in_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[p] && !in_ready[p] |=> in_valid[p] && $stable(
        in_beat[p]
    ));
  end

`endif

endmodule
