// ============================================================================
// tb_egress.sv : both egress units and the host multiplexer
// ============================================================================

module tb_egress;

  import vfw_pkg::*;
  import tb_egress_pkg::*;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    #0.5 rst_n = 1'b1;
  end

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // ==========================================================================
  // Signals
  // ==========================================================================

  logic           [       Ports-1:0]                 alloc_req;
  logic           [       Ports-1:0]                 alloc_grant;
  logic           [       Ports-1:0][WindowBits-1:0] alloc_index;
  logic           [       Ports-1:0]                 decision_valid;
  vfw_decision_t  [       Ports-1:0]                 decision;
  logic           [       Ports-1:0]                 eof_valid;
  vfw_eof_t       [       Ports-1:0]                 eof;
  logic           [       Ports-1:0]                 lane_cmd_valid;
  logic           [       Ports-1:0]                 lane_cmd_ready;
  vfw_lane_cmd_t  [       Ports-1:0]                 lane_cmd;
  logic           [       Ports-1:0]                 lane_valid;
  logic           [       Ports-1:0]                 lane_ready;
  vfw_lane_beat_t [       Ports-1:0]                 lane_beat;
  logic           [       Ports-1:0]                 lane_done_valid;
  logic           [       Ports-1:0][WindowBits-1:0] lane_done_index;
  logic           [       Ports-1:0]                 tx_valid;
  logic           [       Ports-1:0]                 tx_ready;
  vfw_beat_t      [       Ports-1:0]                 tx_beat;
  logic           [       Ports-1:0]                 host_valid;
  logic           [       Ports-1:0]                 host_ready;
  vfw_beat_t      [       Ports-1:0]                 host_beat;
  vfw_host_user_t [       Ports-1:0]                 host_user;
  logic           [       Ports-1:0]                 fate_valid;
  vfw_fate_t      [       Ports-1:0]                 fate;
  logic           [       Ports-1:0]                 host_cut;

  logic                                              host_tvalid;
  logic                                              host_tready;
  logic           [    BeatBits-1:0]                 host_tdata;
  logic           [    KeepBits-1:0]                 host_tkeep;
  logic                                              host_tlast;
  logic           [HostUserBits-1:0]                 host_tuser;

  logic           [       Ports-1:0]                 finished;
  int                                                checks          [Ports];
  int                                                errors          [Ports];

  // ==========================================================================
  // Units under test
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_port

    vfw_egress #(
        .CFG (VfwCfgFull),
        .PORT(1'(p))
    ) u_egress (
        .clk            (clk),
        .rst_n          (rst_n),
        .alloc_req      (alloc_req[p]),
        .alloc_grant    (alloc_grant[p]),
        .alloc_index    (alloc_index[p]),
        .decision_valid (decision_valid[p]),
        .decision       (decision[p]),
        .eof_valid      (eof_valid[p]),
        .eof            (eof[p]),
        .lane_cmd_valid (lane_cmd_valid[p]),
        .lane_cmd_ready (lane_cmd_ready[p]),
        .lane_cmd       (lane_cmd[p]),
        .lane_valid     (lane_valid[p]),
        .lane_ready     (lane_ready[p]),
        .lane_beat      (lane_beat[p]),
        .lane_done_valid(lane_done_valid[p]),
        .lane_done_index(lane_done_index[p]),
        .tx_valid       (tx_valid[p]),
        .tx_ready       (tx_ready[p]),
        .tx_beat        (tx_beat[p]),
        .host_valid     (host_valid[p]),
        .host_ready     (host_ready[p]),
        .host_beat      (host_beat[p]),
        .host_user      (host_user[p]),
        .fate_valid     (fate_valid[p]),
        .fate           (fate[p]),
        .host_cut       (host_cut[p])
    );

    tb_egress_port #(
        .PORT(1'(p))
    ) u_port (
        .clk            (clk),
        .rst_n          (rst_n),
        .alloc_req      (alloc_req[p]),
        .alloc_grant    (alloc_grant[p]),
        .alloc_index    (alloc_index[p]),
        .decision_valid (decision_valid[p]),
        .decision       (decision[p]),
        .eof_valid      (eof_valid[p]),
        .eof            (eof[p]),
        .lane_cmd_valid (lane_cmd_valid[p]),
        .lane_cmd_ready (lane_cmd_ready[p]),
        .lane_cmd       (lane_cmd[p]),
        .lane_valid     (lane_valid[p]),
        .lane_ready     (lane_ready[p]),
        .lane_beat      (lane_beat[p]),
        .lane_done_valid(lane_done_valid[p]),
        .lane_done_index(lane_done_index[p]),
        .tx_valid       (tx_valid[p]),
        .tx_ready       (tx_ready[p]),
        .tx_beat        (tx_beat[p]),
        .fate_valid     (fate_valid[p]),
        .fate           (fate[p]),
        .host_cut       (host_cut[p]),
        .host_in_valid  (host_valid[p]),
        .host_in_ready  (host_ready[p]),
        .host_in_beat   (host_beat[p]),
        .host_tvalid    (host_tvalid),
        .host_tready    (host_tready),
        .host_tdata     (host_tdata),
        .host_tkeep     (host_tkeep),
        .host_tlast     (host_tlast),
        .host_tuser     (host_tuser),
        .finished       (finished[p]),
        .checks         (checks[p]),
        .errors         (errors[p])
    );

  end

  vfw_host_mux u_host_mux (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (host_valid),
      .in_ready   (host_ready),
      .in_beat    (host_beat),
      .in_user    (host_user),
      .host_tvalid(host_tvalid),
      .host_tready(host_tready),
      .host_tdata (host_tdata),
      .host_tkeep (host_tkeep),
      .host_tlast (host_tlast),
      .host_tuser (host_tuser)
  );

  // ==========================================================================
  // Host sink
  // ==========================================================================

  // Always ready while the host keeps up, then random, then mostly stalled,
  // then ready again to drain. The TX pause case keeps the host ready.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_tready <= 1'b0;
    end else if (pause_case() || cycle < QuietEnd || cycle > TrafficEnd + 1000) begin
      host_tready <= 1'b1;
    end else if (cycle < MixedEnd) begin
      host_tready <= $urandom_range(99) < 60;
    end else begin
      host_tready <= $urandom_range(99) < 12;
    end
  end

  // Stream rules on the host output
  int                      stream_checks;
  int                      stream_errors;
  logic                    held_valid;
  logic [    BeatBits-1:0] held_data;
  logic [    KeepBits-1:0] held_keep;
  logic                    held_last;
  logic [HostUserBits-1:0] held_user;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      if (held_valid) begin
        stream_checks++;
        if (!(host_tvalid && host_tdata == held_data && host_tkeep == held_keep
              && host_tlast == held_last && host_tuser == held_user)) begin
          stream_errors++;
          $error("cycle %0d: host stream changed while stalled", cycle);
        end
      end
      held_valid <= host_tvalid && !host_tready;
      held_data  <= host_tdata;
      held_keep  <= host_tkeep;
      held_last  <= host_tlast;
      held_user  <= host_tuser;
    end
  end

  // Round robin at copy boundaries, seen at the multiplexer inputs
  int   turn_checks;
  int   turn_errors;
  logic turn_open;
  logic turn_last;
  int   turn_owner;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_open <= 1'b0;
      turn_last <= 1'b1;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (host_valid[p] && host_ready[p]) begin
          turn_checks++;
          if (turn_open ? (p != turn_owner) : (&host_valid && p == int'(turn_last))) begin
            turn_errors++;
            $error("cycle %0d: host multiplexer took port %0d out of turn", cycle, p);
          end
          if (!turn_open) begin
            turn_owner = p;
            turn_last <= 1'(p);
          end
          turn_open <= !host_beat[p].last;
        end
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    int passed;
    int failed;
    stream_checks = 0;
    stream_errors = 0;
    turn_checks   = 0;
    turn_errors   = 0;
    fork
      begin
        wait (&finished);
      end
      begin
        wait (cycle >= Watchdog);
        $fatal(1, "watchdog: no finish after %0d cycles", Watchdog);
      end
    join_any
    disable fork;
    passed = stream_checks - stream_errors + turn_checks - turn_errors;
    failed = stream_errors + turn_errors;
    for (int p = 0; p < Ports; p++) begin
      passed += checks[p] - errors[p];
      failed += errors[p];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS: test-egress");
    end else begin
      $error("FAIL: test-egress");
    end
    $finish;
  end

endmodule
