// ============================================================================
// vfw_tb_assert.sv : stream and AXI4-Lite protocol checks at the top
// ============================================================================

// ============================================================================
// Stream source in the engine (TX, host, events)
// ============================================================================

module vfw_tb_axis_check #(
    parameter int    DataBits = 256,
    parameter int    KeepBits = 32,
    parameter int    UserBits = 1,
    parameter bit    HasKeep  = 1,
    parameter bit    NoGaps   = 0,
    parameter string Name     = "stream"
) (
    input logic                clk,
    input logic                rst_n,
    input logic                tvalid,
    input logic                tready,
    input logic [DataBits-1:0] tdata,
    input logic [KeepBits-1:0] tkeep,
    input logic                tlast,
    input logic [UserBits-1:0] tuser
);
  logic [2:0] reset_history;
  logic       in_reset;
  logic       in_frame;

  // The engine leaves reset on the second rising edge after rst_n rises
  logic       armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_history <= '0;
    else reset_history <= {reset_history[1:0], 1'b1};
  end
  assign in_reset = !rst_n || !reset_history[1];

  // From a random start state, a reset that is already low at time zero acts
  // only at the first clock edge, so checks start after one edge in reset.
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (tvalid && tready) in_frame <= !tlast;
  end

  function automatic bit keep_ok(logic [KeepBits-1:0] keep, logic last);
    if (!HasKeep) return 1;
    if (!last) return keep == '1;
    if (keep == '0) return 0;
    return ((keep + 1'b1) & keep) == '0;
  endfunction

  // Reset values
  a_reset_idle :
  assert property (@(posedge clk) armed && in_reset |-> !tvalid)
  else $error("%s: tvalid high in reset", Name);

  // Known controls
  a_known :
  assert property (@(posedge clk) disable iff (in_reset || !armed) !$isunknown(tvalid))
  else $error("%s: tvalid unknown", Name);

  a_known_beat :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   tvalid |-> !$isunknown({tdata, tkeep, tlast, tuser}))
  else $error("%s: beat with unknown bits", Name);

  // Stability while stalled
  a_stable :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   tvalid && !tready |=> tvalid && $stable({tdata, tkeep, tlast, tuser}))
  else $error("%s: beat changed or withdrawn while stalled", Name);

  // Byte enables contiguous from bit 0, full except on the last beat
  a_keep :
  assert property (@(posedge clk) disable iff (in_reset || !armed) tvalid |-> keep_ok(tkeep, tlast))
  else $error("%s: tkeep %h not contiguous", Name, tkeep);

  // TX frames run one beat per cycle once started
  if (NoGaps) begin : g_no_gaps
    a_no_underrun :
    assert property (@(posedge clk) disable iff (in_reset || !armed) in_frame |-> tvalid)
    else $error("%s: underrun inside a frame", Name);
  end
endmodule

// ============================================================================
// AXI4-Lite slave in the engine
// ============================================================================

module vfw_tb_axil_check (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [15:0] awaddr,
    input logic [15:0] araddr,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready,
    input logic [1:0]  bresp,
    input logic        arvalid,
    input logic        arready,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [1:0]  rresp,
    input logic        irq
);
  logic [2:0] reset_history;
  logic       in_reset;
  int         writes_open;
  int         reads_open;

  logic       armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_history <= '0;
    else reset_history <= {reset_history[1:0], 1'b1};
  end
  assign in_reset = !rst_n || !reset_history[1];

  // From a random start state, a reset that is already low at time zero acts
  // only at the first clock edge, so checks start after one edge in reset.
  initial armed = 1'b0;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // Outstanding transfers, to catch a response with no request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
      reads_open  <= reads_open + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  // Response timing: a register read answers in the second cycle after its
  // address is taken, and a write in the second cycle after the later of its
  // address and data is taken. A counter low word is answered at most 8
  // cycles (72 while the counters clear after reset) after the slave's own
  // request, which is taken here as the register read timing plus 8. An
  // access inside a unit's window waits for that unit, for which the
  // specification gives no bound, so only its ordering is checked here.
  int  read_wait;
  int  read_limit;
  bit  read_exact;
  bit  aw_held;
  bit  w_held;
  int  write_wait;
  int  since_reset;
  bit  rvalid_q;
  bit  bvalid_q;
  bit  counter_low;
  bit  read_window;
  bit  aw_window;
  bit  write_window;

  function automatic bit in_window(logic [15:0] addr);
    return (addr >= 16'h0400 && addr <= 16'h04FF) || (addr >= 16'h3FF0 && addr <= 16'h7FFF);
  endfunction

  assign counter_low = araddr >= 16'h1000 && araddr < 16'h1400 && araddr[2] == 1'b0;
  assign aw_window   = in_window(awaddr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait   <= -1;
      aw_held     <= 0;
      w_held      <= 0;
      write_wait  <= -1;
      since_reset <= 0;
      rvalid_q    <= 0;
      bvalid_q    <= 0;
    end else if (armed) begin
      since_reset <= since_reset + 1;

      rvalid_q <= rvalid;
      bvalid_q <= bvalid;
      if (read_wait > 0) read_wait <= read_wait + 1;
      if (rvalid && rready) read_wait <= -1;
      if (arvalid && arready) begin
        read_wait   <= 1;
        read_window <= in_window(araddr);
        read_exact  <= !counter_low && !in_window(araddr);
        read_limit  <= in_window(araddr) ? 1000000 : (!counter_low ? 2 :
                                                       (since_reset < 200 ? 74 : 10));
      end
      if (rvalid && read_wait > 0 && !rvalid_q) begin
        if (read_exact && read_wait != 2)
          $error("axil: register read answered %0d cycles after its address", read_wait);
        if (!read_exact && read_wait > read_limit)
          $error("axil: counter read answered %0d cycles after its address", read_wait);
      end
      if (read_wait > read_limit && !rvalid)
        $error("axil: read not answered within %0d cycles", read_limit);

      if (awvalid && awready) begin
        aw_held      <= 1;
        write_window <= aw_window;
      end
      if (wvalid && wready) w_held <= 1;
      if ((aw_held || (awvalid && awready)) && (w_held || (wvalid && wready)) && write_wait < 0)
        write_wait <= 0;
      else if (write_wait >= 0 && !bvalid) write_wait <= write_wait + 1;
      // Both held from the edge that takes the second of them, the write is
      // performed at the next edge, and bvalid follows in the cycle after.
      if (bvalid && write_wait >= 0 && write_wait != 1 && !bvalid_q && !write_window)
        $error("axil: write response %0d cycles after address and data", write_wait + 1);
      if (write_wait > 1 && !bvalid && !write_window) $error("axil: write response late");
      if (bvalid && bready) begin
        aw_held    <= 0;
        w_held     <= 0;
        write_wait <= -1;
      end
    end
  end

  a_reset_ready :
  assert property (@(posedge clk) armed && in_reset |-> !awready && !wready && !arready)
  else $error("axil: ready high in reset");

  // The readies stay low in the first cycle after reset as well
  a_first_cycle_ready :
  assert property (@(posedge clk) armed && rst_n && reset_history[1:0] == 2'b11 &&
                   !reset_history[2] |-> !awready && !wready && !arready)
  else $error("axil: ready high in the first cycle after reset");

  a_reset_valid :
  assert property (@(posedge clk) armed && in_reset |-> !bvalid && !rvalid && !irq)
  else $error("axil: response or irq in reset");

  a_known :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   !$isunknown({awready, wready, bvalid, arready, rvalid, irq}))
  else $error("axil: unknown control");

  a_b_stable :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   bvalid && !bready |=> bvalid && $stable(bresp))
  else $error("axil: write response withdrawn");

  a_r_stable :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
  else $error("axil: read data withdrawn or changed");

  a_r_known :
  assert property (@(posedge clk) disable iff (in_reset || !armed) rvalid |-> !$isunknown({rdata, rresp}))
  else $error("axil: read data unknown");

  a_b_request :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   bvalid |-> writes_open > 0 || (awvalid && awready))
  else $error("axil: write response without a request");

  a_r_request :
  assert property (@(posedge clk) disable iff (in_reset || !armed)
                   rvalid |-> reads_open > 0 || (arvalid && arready))
  else $error("axil: read data without a request");
endmodule

// ============================================================================
// Bindings
// ============================================================================

bind vfw_top vfw_tb_axis_check #(
    .NoGaps(1),
    .Name  ("tx0")
) u_tb_tx0_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tx0_tvalid),
    .tready(m_axis_tx0_tready),
    .tdata (m_axis_tx0_tdata),
    .tkeep (m_axis_tx0_tkeep),
    .tlast (m_axis_tx0_tlast),
    .tuser (m_axis_tx0_tuser)
);

bind vfw_top vfw_tb_axis_check #(
    .NoGaps(1),
    .Name  ("tx1")
) u_tb_tx1_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_tx1_tvalid),
    .tready(m_axis_tx1_tready),
    .tdata (m_axis_tx1_tdata),
    .tkeep (m_axis_tx1_tkeep),
    .tlast (m_axis_tx1_tlast),
    .tuser (m_axis_tx1_tuser)
);

bind vfw_top vfw_tb_axis_check #(
    .UserBits(32),
    .Name    ("host")
) u_tb_host_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_host_tvalid),
    .tready(m_axis_host_tready),
    .tdata (m_axis_host_tdata),
    .tkeep (m_axis_host_tkeep),
    .tlast (m_axis_host_tlast),
    .tuser (m_axis_host_tuser)
);

bind vfw_top vfw_tb_axis_check #(
    .DataBits(64),
    .KeepBits(1),
    .HasKeep (0),
    .Name    ("event")
) u_tb_event_check (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_event_tvalid),
    .tready(m_axis_event_tready),
    .tdata (m_axis_event_tdata),
    .tkeep (1'b1),
    .tlast (m_axis_event_tlast),
    .tuser (1'b0)
);

bind vfw_top vfw_tb_axil_check u_tb_axil_check (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .araddr (s_axil_araddr),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp),
    .irq    (irq)
);
