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
  logic room;
  logic take;

  // Inside a copy the owner keeps the stream. Between copies the port that
  // did not go last wins when both wait. An egress unit offers a copy only
  // once it cannot stall on its TX port.
  always_comb begin
    if (open_q) begin
      select = owner_q;
    end else if (in_valid[!last_q]) begin
      select = !last_q;
    end else begin
      select = last_q;
    end
  end

  assign in_ready = room ? (Ports'(1) << select) : '0;
  assign take     = in_valid[select] && room;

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
  // Output buffer
  // ==========================================================================

  // Two entries with registered pointers, so that host_tready only steers
  // the pointer and flags and the ready to the egress units comes from a
  // register. The stream runs one beat per cycle while tready is high.
  typedef struct packed {
    logic [BeatBits-1:0]     data;
    logic [KeepBits-1:0]     keep;
    logic                    last;
    logic [HostUserBits-1:0] user;
  } entry_t;

  vfw_beat_t      beat;
  vfw_host_user_t user;
  entry_t         entry_q [2];
  logic           write_q;
  logic           read_q;
  logic           full_q;
  logic           pop;

  assign beat = in_beat[select];

  always_comb begin
    user       = open_q ? '0 : in_user[select];
    user.error = beat.last && beat.error;
  end

  assign room = !full_q;
  assign pop  = host_tvalid && host_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tvalid <= 1'b0;
      full_q      <= 1'b0;
      write_q     <= 1'b0;
      read_q      <= 1'b0;
    end else begin
      if (take) begin
        write_q <= !write_q;
      end
      if (pop) begin
        read_q <= !read_q;
      end
      if (take && !pop) begin
        host_tvalid <= 1'b1;
        full_q      <= host_tvalid;
      end else if (pop && !take) begin
        host_tvalid <= full_q;
        full_q      <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      entry_q[write_q] <= '{data: beat.data, keep: beat.keep, last: beat.last,
                            user: HostUserBits'(user)};
    end
  end

  assign host_tdata = entry_q[read_q].data;
  assign host_tkeep = entry_q[read_q].keep;
  assign host_tlast = entry_q[read_q].last;
  assign host_tuser = entry_q[read_q].user;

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

  a_full_valid :
  assert property (@(posedge clk) disable iff (!rst_n) full_q |-> host_tvalid);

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
