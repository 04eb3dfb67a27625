// ============================================================================
// vfw_tb_xstart.sv : known control outputs after a start from X
// ============================================================================

module vfw_tb_xstart #(
    parameter int Controls = 10,
    parameter int Payload  = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic [Controls-1:0] controls,
    input logic [ Payload-1:0] payload_valid,
    input logic [ Payload-1:0] payload_unknown
);
  localparam int MessagesShown = 20;

  // Names from the most significant bit down, in the order of the bind below
  localparam string ControlNames[Controls] = '{
      "m_axis_tx0_tvalid",
      "m_axis_tx1_tvalid",
      "m_axis_host_tvalid",
      "m_axis_event_tvalid",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "irq"
  };
  localparam string PayloadNames[Payload] = '{
      "tx0 beat",
      "tx1 beat",
      "host beat",
      "event beat",
      "write response",
      "read response"
  };

  logic   [2:0] reset_history;
  logic         in_reset;
  logic         armed;
  longint       cycles_in_reset;
  longint       cycles_after_reset;
  longint       unknown_controls;
  longint       unknown_payload;
  int           required_cycles;

  initial begin
    if (!$value$plusargs("XSTART_CYCLES=%d", required_cycles)) required_cycles = 500;
    cycles_in_reset    = 0;
    cycles_after_reset = 0;
    unknown_controls   = 0;
    unknown_payload    = 0;
  end

  // The engine leaves reset on the second rising edge after rst_n rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_history <= '0;
    else reset_history <= {reset_history[1:0], 1'b1};
  end
  assign in_reset = !rst_n || !reset_history[1];

  // Nothing is checked before the first clock edge with rst_n low
  initial armed = 1'b0;
  always @(posedge clk) if (rst_n === 1'b0) armed <= 1'b1;

  // Sampled at the falling edge, where the outputs of the last rising edge
  // have settled in a netlist without delays
  always @(negedge clk) begin
    if (armed) begin
      if (in_reset) cycles_in_reset++;
      else cycles_after_reset++;

      for (int i = 0; i < Controls; i++) begin
        if ($isunknown(controls[Controls-1-i])) begin
          unknown_controls++;
          if (unknown_controls <= MessagesShown)
            $error(
                "xstart: %s is %b in cycle %0d %s",
                ControlNames[i],
                controls[Controls-1-i],
                in_reset ? cycles_in_reset : cycles_after_reset,
                in_reset ? "of reset" : "after reset"
            );
        end
      end

      for (int i = 0; i < Payload; i++) begin
        if (payload_valid[Payload-1-i] !== 1'b0 && payload_unknown[Payload-1-i] !== 1'b0) begin
          unknown_payload++;
          if (unknown_payload <= MessagesShown)
            $error(
                "xstart: %s with unknown bits in cycle %0d %s",
                PayloadNames[i],
                in_reset ? cycles_in_reset : cycles_after_reset,
                in_reset ? "of reset" : "after reset"
            );
        end
      end
    end
  end

  // Summary, with too few cycles after reset taken as a failure
  final begin
    $display("XSTART: %0d cycles after reset, %0d in reset, unknown: %0d controls, %0d payloads",
             cycles_after_reset, cycles_in_reset, unknown_controls, unknown_payload);
    if (cycles_after_reset < required_cycles)
      $display(
          "XSTART FAIL: %0d cycles after reset, %0d required", cycles_after_reset, required_cycles
      );
    else if (unknown_controls != 0 || unknown_payload != 0)
      $display("XSTART FAIL: unknown outputs");
    else $display("XSTART PASS: %0d control outputs known in every cycle", Controls);
  end
endmodule

// ============================================================================
// Binding
// ============================================================================

bind vfw_top vfw_tb_xstart u_tb_xstart (
    .clk(clk),
    .rst_n(rst_n),
    .controls({
      m_axis_tx0_tvalid,
      m_axis_tx1_tvalid,
      m_axis_host_tvalid,
      m_axis_event_tvalid,
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rvalid,
      irq
    }),
    .payload_valid({
      m_axis_tx0_tvalid,
      m_axis_tx1_tvalid,
      m_axis_host_tvalid,
      m_axis_event_tvalid,
      s_axil_bvalid,
      s_axil_rvalid
    }),
    .payload_unknown({
      $isunknown({m_axis_tx0_tdata, m_axis_tx0_tkeep, m_axis_tx0_tlast, m_axis_tx0_tuser}),
      $isunknown({m_axis_tx1_tdata, m_axis_tx1_tkeep, m_axis_tx1_tlast, m_axis_tx1_tuser}),
      $isunknown({m_axis_host_tdata, m_axis_host_tkeep, m_axis_host_tlast, m_axis_host_tuser}),
      $isunknown({m_axis_event_tdata, m_axis_event_tlast}),
      $isunknown(s_axil_bresp),
      $isunknown({s_axil_rdata, s_axil_rresp})
    })
);
